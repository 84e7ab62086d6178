// Acquisition engine. A request from the host's FIFO resamples one input into
// a snapshot of 4-bit points, transforms its code replica once into the
// code-FFT cache, and searches the Doppler cells by FFT correlation with
// noncoherent sums over segments of two code periods. The winning cell is
// searched again for the second peak, the ratio test decides, and a found
// satellite is handed to a channel through the host's handoff load port.
module jnd_acq #(
    parameter integer NUM_INPUTS = 6,
    parameter integer LOG2N_MAX  = 15
) (
    clk,
    rst_n,
    tb_tick,
    tb_sample_count,
    cond_i,
    cond_q,
    cond_blank,
    unit_req_valid,
    unit_req_sel,
    unit_req_write,
    unit_req_addr,
    unit_req_wdata,
    acq_rsp_valid,
    acq_rsp_err,
    acq_rsp_rdata,
    acq_ho_valid,
    acq_ho_ch,
    acq_ho_words,
    host_ho_done,
    host_ho_result,
    acq_mc_req_valid,
    acq_mc_req_addr,
    acq_mc_req_tag,
    acq_mc_req_ready,
    acq_mc_rsp_valid,
    acq_mc_rsp_data,
    mc_host_write_event,
    acq_valid,
    acq_data
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  input wire clk;
  input wire rst_n;

  // Sample grid and conditioned inputs
  input wire tb_tick;
  input wire [63:0] tb_sample_count;
  input wire [MAX_INPUTS*CS_W-1:0] cond_i;
  input wire [MAX_INPUTS*CS_W-1:0] cond_q;
  input wire [MAX_INPUTS-1:0] cond_blank;

  // Unit register bus
  input wire unit_req_valid;
  input wire [1:0] unit_req_sel;
  input wire unit_req_write;
  input wire [7:0] unit_req_addr;
  input wire [31:0] unit_req_wdata;
  output wire acq_rsp_valid;
  output wire acq_rsp_err;
  output wire [31:0] acq_rsp_rdata;

  // Handoff load port
  output wire acq_ho_valid;
  output wire [5:0] acq_ho_ch;
  output wire [767:0] acq_ho_words;
  input wire host_ho_done;
  input wire [1:0] host_ho_result;

  // Memory-code RAM port
  output wire acq_mc_req_valid;
  output wire [MCODE_ADDR_W-1:0] acq_mc_req_addr;
  output wire [4:0] acq_mc_req_tag;
  input wire acq_mc_req_ready;
  input wire acq_mc_rsp_valid;
  input wire [63:0] acq_mc_rsp_data;
  input wire mc_host_write_event;

  // Result records to DMA queue 2
  output wire acq_valid;
  output wire [255:0] acq_data;


  localparam integer TAG_W = 195;

  // Request FIFO and registers
  wire [  2:0] regs_fifo_level;
  wire         ctl_fifo_pop;
  // The entry holds whole words, and the bits outside the named fields are 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [783:0] regs_fifo_head;
  /* verilator lint_on UNUSEDSIGNAL */
  wire         regs_flushed_waiting;
  wire         ctl_flushed_take;
  wire [ 15:0] regs_flushed_seq;
  wire [  2:0] regs_flushed_input;
  wire [  3:0] regs_flushed_log2n;
  wire [  5:0] regs_flushed_segments;
  wire         regs_flushed_ho_en;
  wire [  5:0] regs_flushed_channel;
  wire         regs_abort;
  wire         regs_flush;
  wire         regs_cache_clear;
  wire         ho_tpl_rd_valid;
  wire [  5:0] ho_tpl_rd_addr;
  wire         regs_tpl_rd_ready;
  wire [ 31:0] regs_tpl_rd_data;
  wire         ctl_busy;
  wire [  2:0] ctl_stage;
  wire [ 15:0] ctl_seq;
  wire         ctl_rec_push;
  wire         cache_transform_start;
  wire [  7:0] cache_occupied;
  wire [  7:0] cache_memory;
  wire         cache_transform_busy;

  jnd_acq_regs #(
      .NUM_INPUTS(NUM_INPUTS),
      .LOG2N_MAX (LOG2N_MAX)
  ) u_regs (
      .clk                  (clk),
      .rst_n                (rst_n),
      .unit_req_valid       (unit_req_valid),
      .unit_req_sel         (unit_req_sel),
      .unit_req_write       (unit_req_write),
      .unit_req_addr        (unit_req_addr),
      .unit_req_wdata       (unit_req_wdata),
      .acq_rsp_valid        (acq_rsp_valid),
      .acq_rsp_err          (acq_rsp_err),
      .acq_rsp_rdata        (acq_rsp_rdata),
      .regs_fifo_level      (regs_fifo_level),
      .ctl_fifo_pop         (ctl_fifo_pop),
      .regs_fifo_head       (regs_fifo_head),
      .regs_flushed_waiting (regs_flushed_waiting),
      .ctl_flushed_take     (ctl_flushed_take),
      .regs_flushed_seq     (regs_flushed_seq),
      .regs_flushed_input   (regs_flushed_input),
      .regs_flushed_log2n   (regs_flushed_log2n),
      .regs_flushed_segments(regs_flushed_segments),
      .regs_flushed_ho_en   (regs_flushed_ho_en),
      .regs_flushed_channel (regs_flushed_channel),
      .regs_abort           (regs_abort),
      .regs_flush           (regs_flush),
      .regs_cache_clear     (regs_cache_clear),
      .ho_tpl_rd_valid      (ho_tpl_rd_valid),
      .ho_tpl_rd_addr       (ho_tpl_rd_addr),
      .regs_tpl_rd_ready    (regs_tpl_rd_ready),
      .regs_tpl_rd_data     (regs_tpl_rd_data),
      .ctl_busy             (ctl_busy),
      .ctl_stage            (ctl_stage),
      .ctl_seq              (ctl_seq),
      .rec_push             (ctl_rec_push),
      .cache_transform_start(cache_transform_start),
      .cache_occupied       (cache_occupied),
      .cache_memory         (cache_memory),
      .cache_transform_busy (cache_transform_busy)
  );

  // Fields of the request in progress, held by the FIFO's read register
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] req_cfg = regs_fifo_head[32*ACQW_CFG+:32];
  wire [31:0] req_rate = regs_fifo_head[32*ACQW_RATE+:32];
  wire [24:0] req_code_len = regs_fifo_head[32*ACQW_CODE_LEN+:25];
  wire [24:0] req_a_taps = regs_fifo_head[32*ACQW_A_TAPS+:25];
  wire [24:0] req_b_taps = regs_fifo_head[32*ACQW_B_TAPS+:25];
  wire [24:0] req_a_init = regs_fifo_head[32*ACQW_A_INIT+:25];
  wire [24:0] req_b_init = regs_fifo_head[32*ACQW_B_INIT+:25];
  wire [31:0] req_code_gen = regs_fifo_head[32*ACQW_CODE_GEN+:32];
  wire [31:0] req_code_rate = regs_fifo_head[32*ACQW_CODE_RATE+:32];
  wire [31:0] req_fine_start = regs_fifo_head[32*ACQW_FINE_START+:32];
  wire [31:0] req_fine_step = regs_fifo_head[32*ACQW_FINE_STEP+:32];
  wire [31:0] req_coarse = regs_fifo_head[32*ACQW_COARSE+:32];
  wire [31:0] req_cells = regs_fifo_head[32*ACQW_CELLS+:32];
  wire [31:0] req_peak = regs_fifo_head[32*ACQW_PEAK+:32];
  wire [31:0] req_ho_ctrl = regs_fifo_head[32*ACQW_HO_CTRL+:32];
  wire [31:0] req_margin = regs_fifo_head[32*ACQW_HO_MARGIN+:32];
  wire [31:0] req_spp = regs_fifo_head[32*ACQW_HO_SPP+:32];
  wire [31:0] req_offset = regs_fifo_head[32*ACQW_HO_OFFSET+:32];
  wire [47:0] req_period = {
    regs_fifo_head[32*ACQW_HO_PERIOD_HI+:16], regs_fifo_head[32*ACQW_HO_PERIOD_LO+:32]
  };
  wire [31:0] req_period_k = regs_fifo_head[32*ACQW_HO_PERIOD_K+:32];
  wire [31:0] req_inv_period = regs_fifo_head[32*ACQW_HO_INV_PERIOD+:32];
  wire [31:0] req_code_base = regs_fifo_head[32*ACQW_HO_CODE_BASE+:32];
  wire [31:0] req_code_k = regs_fifo_head[32*ACQW_HO_CODE_K+:32];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 3:0] req_log2n = req_cfg[ACFG_LOG2N_LSB+:ACQ_LOG2N_W];
  wire [ 5:0] req_segments = req_cfg[ACFG_SEGMENTS_LSB+:ACQ_SEGMENTS_W];
  wire [17:0] req_points = {11'd0, ({1'b0, req_segments} + 7'd1)} << (req_log2n - 4'd1);
  wire [TAG_W-1:0] req_tag = {
    req_log2n,
    req_cfg[ACFG_BOC],
    req_cfg[ACFG_MEM],
    req_code_len,
    req_a_taps,
    req_b_taps,
    req_a_init,
    req_b_init,
    req_code_gen,
    req_code_rate
  };

  // Control
  wire ctl_snap_start;
  wire ctl_snap_stop;
  wire snap_busy;
  wire snap_done;
  wire [63:0] snap_stamp;
  wire ctl_cache_lookup;
  wire cache_lookup_done;
  wire cache_hit;
  wire [2:0] cache_region;
  wire ctl_cache_commit;
  wire ctl_cache_drop;
  wire ctl_code_start;
  wire ctl_code_stop;
  wire code_busy;
  wire ctl_feed_transform;
  wire ctl_feed_search;
  wire ctl_feed_rerun;
  wire ctl_feed_abort;
  wire feed_busy;
  wire feed_fft_valid;
  wire dif_busy;
  wire ctl_dif_flush;
  wire prod_busy;
  wire prod_fft_valid;
  wire dit_busy;
  wire ctl_dit_flush;
  wire ctl_discard;
  wire ctl_accum_start;
  wire accum_busy;
  wire ctl_ho_go;
  wire ctl_ho_abort;
  wire ho_done;
  wire [2:0] ho_status;
  wire ctl_rec_flushed;
  wire [2:0] ctl_rec_status;
  wire ctl_rec_full;
  wire ctl_rec_stamp;
  wire ctl_rec_cached;

  jnd_acq_ctl u_ctl (
      .clk                 (clk),
      .rst_n               (rst_n),
      .regs_fifo_level     (regs_fifo_level),
      .ctl_fifo_pop        (ctl_fifo_pop),
      .regs_fifo_head      (regs_fifo_head),
      .regs_flushed_waiting(regs_flushed_waiting),
      .ctl_flushed_take    (ctl_flushed_take),
      .regs_flushed_seq    (regs_flushed_seq),
      .regs_abort          (regs_abort),
      .regs_flush          (regs_flush),
      .ctl_busy            (ctl_busy),
      .ctl_stage           (ctl_stage),
      .ctl_seq             (ctl_seq),
      .ctl_snap_start      (ctl_snap_start),
      .ctl_snap_stop       (ctl_snap_stop),
      .snap_busy           (snap_busy),
      .snap_done           (snap_done),
      .ctl_cache_lookup    (ctl_cache_lookup),
      .cache_lookup_done   (cache_lookup_done),
      .cache_hit           (cache_hit),
      .ctl_cache_commit    (ctl_cache_commit),
      .ctl_cache_drop      (ctl_cache_drop),
      .ctl_code_start      (ctl_code_start),
      .ctl_code_stop       (ctl_code_stop),
      .code_busy           (code_busy),
      .ctl_feed_transform  (ctl_feed_transform),
      .ctl_feed_search     (ctl_feed_search),
      .ctl_feed_rerun      (ctl_feed_rerun),
      .ctl_feed_abort      (ctl_feed_abort),
      .feed_busy           (feed_busy),
      .feed_fft_valid      (feed_fft_valid),
      .dif_busy            (dif_busy),
      .ctl_dif_flush       (ctl_dif_flush),
      .prod_busy           (prod_busy),
      .prod_fft_valid      (prod_fft_valid),
      .dit_busy            (dit_busy),
      .ctl_dit_flush       (ctl_dit_flush),
      .ctl_discard         (ctl_discard),
      .ctl_accum_start     (ctl_accum_start),
      .accum_busy          (accum_busy),
      .ctl_ho_go           (ctl_ho_go),
      .ctl_ho_abort        (ctl_ho_abort),
      .ho_done             (ho_done),
      .ho_status           (ho_status),
      .ctl_rec_push        (ctl_rec_push),
      .ctl_rec_flushed     (ctl_rec_flushed),
      .ctl_rec_status      (ctl_rec_status),
      .ctl_rec_full        (ctl_rec_full),
      .ctl_rec_stamp       (ctl_rec_stamp),
      .ctl_rec_cached      (ctl_rec_cached)
  );

  // Resampler and snapshot
  wire        feed_rd_valid;
  wire [14:0] feed_rd_addr;
  wire [31:0] snap_rd_data;

  jnd_acq_snap u_snap (
      .clk            (clk),
      .rst_n          (rst_n),
      .tb_tick        (tb_tick),
      .tb_sample_count(tb_sample_count),
      .cond_i         (cond_i),
      .cond_q         (cond_q),
      .cond_blank     (cond_blank),
      .ctl_snap_start (ctl_snap_start),
      .ctl_snap_stop  (ctl_snap_stop),
      .ctl_snap_input (req_cfg[ACFG_INPUT_LSB+:INPUT_SEL_W]),
      .ctl_snap_quant (req_cfg[ACFG_QUANT_LSB+:ACQ_QUANT_W]),
      .ctl_snap_rate  (req_rate),
      .ctl_snap_points(req_points),
      .snap_busy      (snap_busy),
      .snap_done      (snap_done),
      .snap_stamp     (snap_stamp),
      .feed_rd_valid  (feed_rd_valid),
      .feed_rd_addr   (feed_rd_addr),
      .snap_rd_data   (snap_rd_data)
  );

  // Code replica
  wire code_point_valid;
  wire code_point_neg;
  wire code_point_zero;

  jnd_acq_code u_code (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctl_code_start  (ctl_code_start),
      .ctl_code_stop   (ctl_code_stop),
      .ctl_code_log2n  (req_log2n),
      .ctl_code_mem    (req_cfg[ACFG_MEM]),
      .ctl_code_boc    (req_cfg[ACFG_BOC]),
      .ctl_code_len    (req_code_len),
      .ctl_code_a_taps (req_a_taps),
      .ctl_code_b_taps (req_b_taps),
      .ctl_code_a_init (req_a_init),
      .ctl_code_b_init (req_b_init),
      .ctl_code_gen    (req_code_gen),
      .ctl_code_rate   (req_code_rate),
      .code_busy       (code_busy),
      .code_point_valid(code_point_valid),
      .code_point_neg  (code_point_neg),
      .code_point_zero (code_point_zero),
      .acq_mc_req_valid(acq_mc_req_valid),
      .acq_mc_req_addr (acq_mc_req_addr),
      .acq_mc_req_tag  (acq_mc_req_tag),
      .acq_mc_req_ready(acq_mc_req_ready),
      .acq_mc_rsp_valid(acq_mc_rsp_valid),
      .acq_mc_rsp_data (acq_mc_rsp_data)
  );

  // Feed of the forward FFT
  wire [39:0] accum_peak;
  wire [14:0] accum_lag;
  wire [ 7:0] accum_fine;
  wire [31:0] accum_freq;
  wire [15:0] accum_shift;
  wire [39:0] accum_second;
  wire        feed_desc_valid;
  wire [63:0] feed_desc;
  wire [ 9:0] feed_fft_re;
  wire [ 9:0] feed_fft_im;

  jnd_acq_feed #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_feed (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_feed_transform   (ctl_feed_transform),
      .ctl_feed_search      (ctl_feed_search),
      .ctl_feed_rerun       (ctl_feed_rerun),
      .ctl_feed_abort       (ctl_feed_abort),
      .ctl_feed_log2n       (req_log2n),
      .ctl_feed_segments    (req_segments),
      .ctl_feed_fine_count  (ctl_feed_rerun ? 8'd1 : req_cells[ACELLS_FINE_LSB+:ACQ_COUNT_W]),
      .ctl_feed_coarse_count(ctl_feed_rerun ? 8'd1 : req_cells[ACELLS_COARSE_LSB+:ACQ_COUNT_W]),
      .ctl_feed_fine_start  (ctl_feed_rerun ? accum_freq : req_fine_start),
      .ctl_feed_fine_step   (req_fine_step),
      .ctl_feed_coarse_start(ctl_feed_rerun ? accum_shift : req_coarse[15:0]),
      .ctl_feed_coarse_step (req_coarse[31:16]),
      .ctl_feed_rerun_fine  (accum_fine),
      .feed_busy            (feed_busy),
      .code_point_valid     (code_point_valid),
      .code_point_neg       (code_point_neg),
      .code_point_zero      (code_point_zero),
      .feed_rd_valid        (feed_rd_valid),
      .feed_rd_addr         (feed_rd_addr),
      .snap_rd_data         (snap_rd_data),
      .feed_desc_valid      (feed_desc_valid),
      .feed_desc            (feed_desc),
      .feed_fft_valid       (feed_fft_valid),
      .feed_fft_re          (feed_fft_re),
      .feed_fft_im          (feed_fft_im)
  );

  // Forward FFT
  wire                 dif_out_valid;
  wire [         15:0] dif_out_re;
  wire [         15:0] dif_out_im;
  wire [LOG2N_MAX-1:0] dif_out_index;
  wire                 dif_out_first;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                 dif_out_last;
  wire                 dit_out_last;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_acq_fft_dif #(
      .LOG2N_MAX(LOG2N_MAX),
      .IN_W     (ACQ_FWD_IN_W),
      .OUT_W    (ACQ_FWD_OUT_W)
  ) u_dif (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_log2n    (req_log2n),
      .fft_in_valid (feed_fft_valid),
      .fft_in_re    (feed_fft_re),
      .fft_in_im    (feed_fft_im),
      .fft_flush    (ctl_dif_flush),
      .fft_out_valid(dif_out_valid),
      .fft_out_re   (dif_out_re),
      .fft_out_im   (dif_out_im),
      .fft_out_index(dif_out_index),
      .fft_out_first(dif_out_first),
      .fft_out_last (dif_out_last),
      .fft_busy     (dif_busy)
  );

  // Product with the cached code transform
  wire                    prod_cache_wr_valid;
  wire [   LOG2N_MAX-1:0] prod_cache_wr_addr;
  wire [            31:0] prod_cache_wr_data;
  wire                    prod_cache_rd_valid;
  wire [   LOG2N_MAX-1:0] prod_cache_rd_addr;
  wire [            31:0] cache_rd_data;
  wire [ACQ_INV_IN_W-1:0] prod_fft_re;
  wire [ACQ_INV_IN_W-1:0] prod_fft_im;
  wire                    prod_desc_valid;
  wire [            63:0] prod_desc;

  jnd_acq_prod #(
      .LOG2N_MAX(LOG2N_MAX),
      .INV_IN_W (ACQ_INV_IN_W)
  ) u_prod (
      .clk                (clk),
      .rst_n              (rst_n),
      .ctl_log2n          (req_log2n),
      .ctl_cache_region   (cache_region),
      .ctl_discard        (ctl_discard),
      .feed_desc_valid    (feed_desc_valid),
      .feed_desc          (feed_desc),
      .dif_out_valid      (dif_out_valid),
      .dif_out_re         (dif_out_re),
      .dif_out_im         (dif_out_im),
      .dif_out_index      (dif_out_index),
      .dif_out_first      (dif_out_first),
      .prod_cache_wr_valid(prod_cache_wr_valid),
      .prod_cache_wr_addr (prod_cache_wr_addr),
      .prod_cache_wr_data (prod_cache_wr_data),
      .prod_cache_rd_valid(prod_cache_rd_valid),
      .prod_cache_rd_addr (prod_cache_rd_addr),
      .cache_rd_data      (cache_rd_data),
      .prod_fft_valid     (prod_fft_valid),
      .prod_fft_re        (prod_fft_re),
      .prod_fft_im        (prod_fft_im),
      .prod_desc_valid    (prod_desc_valid),
      .prod_desc          (prod_desc),
      .prod_busy          (prod_busy)
  );

  // Code-FFT cache
  jnd_acq_cache #(
      .LOG2N_MAX(LOG2N_MAX),
      .TAG_W    (TAG_W)
  ) u_cache (
      .clk                  (clk),
      .rst_n                (rst_n),
      .ctl_cache_lookup     (ctl_cache_lookup),
      .ctl_cache_size       (req_log2n[1:0]),
      .ctl_cache_mem        (req_cfg[ACFG_MEM]),
      .ctl_cache_tag        (req_tag),
      .cache_lookup_done    (cache_lookup_done),
      .cache_hit            (cache_hit),
      .cache_region         (cache_region),
      .ctl_cache_commit     (ctl_cache_commit),
      .ctl_cache_drop       (ctl_cache_drop),
      .mc_host_write_event  (mc_host_write_event),
      .regs_cache_clear     (regs_cache_clear),
      .prod_cache_wr_valid  (prod_cache_wr_valid),
      .prod_cache_wr_addr   (prod_cache_wr_addr),
      .prod_cache_wr_data   (prod_cache_wr_data),
      .prod_cache_rd_valid  (prod_cache_rd_valid),
      .prod_cache_rd_addr   (prod_cache_rd_addr),
      .cache_rd_data        (cache_rd_data),
      .cache_occupied       (cache_occupied),
      .cache_memory         (cache_memory),
      .cache_transform_start(cache_transform_start),
      .cache_transform_busy (cache_transform_busy)
  );

  // Inverse FFT
  wire                     dit_out_valid;
  wire [ACQ_INV_OUT_W-1:0] dit_out_re;
  wire [ACQ_INV_OUT_W-1:0] dit_out_im;
  wire [    LOG2N_MAX-1:0] dit_out_index;
  wire                     dit_out_first;

  jnd_acq_fft_dit #(
      .LOG2N_MAX(LOG2N_MAX),
      .IN_W     (ACQ_INV_IN_W),
      .OUT_W    (ACQ_INV_OUT_W)
  ) u_dit (
      .clk          (clk),
      .rst_n        (rst_n),
      .fft_log2n    (req_log2n),
      .fft_in_valid (prod_fft_valid),
      .fft_in_re    (prod_fft_re),
      .fft_in_im    (prod_fft_im),
      .fft_flush    (ctl_dit_flush),
      .fft_out_valid(dit_out_valid),
      .fft_out_re   (dit_out_re),
      .fft_out_im   (dit_out_im),
      .fft_out_index(dit_out_index),
      .fft_out_first(dit_out_first),
      .fft_out_last (dit_out_last),
      .fft_busy     (dit_busy)
  );

  // Noncoherent sums and peaks
  jnd_acq_accum #(
      .LOG2N_MAX(LOG2N_MAX),
      .INV_OUT_W(ACQ_INV_OUT_W)
  ) u_accum (
      .clk            (clk),
      .rst_n          (rst_n),
      .ctl_log2n      (req_log2n),
      .ctl_zone       (req_peak[APEAK_ZONE_LSB+:ACQ_ZONE_W]),
      .ctl_discard    (ctl_discard),
      .ctl_accum_start(ctl_accum_start),
      .prod_desc_valid(prod_desc_valid),
      .prod_desc      (prod_desc),
      .dit_out_valid  (dit_out_valid),
      .dit_out_re     (dit_out_re),
      .dit_out_im     (dit_out_im),
      .dit_out_index  (dit_out_index),
      .dit_out_first  (dit_out_first),
      .accum_peak     (accum_peak),
      .accum_lag      (accum_lag),
      .accum_fine     (accum_fine),
      .accum_freq     (accum_freq),
      .accum_shift    (accum_shift),
      .accum_second   (accum_second),
      .accum_busy     (accum_busy)
  );

  // Threshold test and handoff
  // The record keeps 48 bits of the start sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire [63:0] ho_start;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_acq_handoff u_handoff (
      .clk              (clk),
      .rst_n            (rst_n),
      .ctl_ho_go        (ctl_ho_go),
      .ctl_ho_abort     (ctl_ho_abort),
      .ho_done          (ho_done),
      .ho_status        (ho_status),
      .ho_start         (ho_start),
      .ctl_log2n        (req_log2n),
      .ctl_rate         (req_rate),
      .ctl_threshold    (req_peak[APEAK_THRESHOLD_LSB+:ACQ_THRESHOLD_W]),
      .ctl_ho_en        (req_ho_ctrl[AHO_EN]),
      .ctl_ho_channel   (req_ho_ctrl[AHO_CHANNEL_LSB+:CHANNEL_W]),
      .ctl_ho_template  (req_ho_ctrl[AHO_TEMPLATE_LSB+:2]),
      .ctl_margin       (req_margin),
      .ctl_spp          (req_spp),
      .ctl_offset       (req_offset),
      .ctl_period       (req_period),
      .ctl_period_k     (req_period_k),
      .ctl_inv_period   (req_inv_period),
      .ctl_code_base    (req_code_base),
      .ctl_code_k       (req_code_k),
      .accum_peak       (accum_peak),
      .accum_second     (accum_second),
      .accum_lag        (accum_lag),
      .accum_freq       (accum_freq),
      .accum_shift      (accum_shift),
      .snap_stamp       (snap_stamp),
      .ho_tpl_rd_valid  (ho_tpl_rd_valid),
      .ho_tpl_rd_addr   (ho_tpl_rd_addr),
      .regs_tpl_rd_ready(regs_tpl_rd_ready),
      .regs_tpl_rd_data (regs_tpl_rd_data),
      .acq_ho_valid     (acq_ho_valid),
      .acq_ho_ch        (acq_ho_ch),
      .acq_ho_words     (acq_ho_words),
      .host_ho_done     (host_ho_done),
      .host_ho_result   (host_ho_result)
  );

  // Result record: a flushed request's fields come from the record RAM
  wire [INPUT_SEL_W-1:0] rec_input = ctl_rec_flushed ? regs_flushed_input :
      req_cfg[ACFG_INPUT_LSB+:INPUT_SEL_W];
  wire [3:0] rec_log2n = ctl_rec_flushed ? regs_flushed_log2n : req_log2n;
  wire [5:0] rec_segments = ctl_rec_flushed ? regs_flushed_segments : req_segments;
  wire rec_ho_en = ctl_rec_flushed ? regs_flushed_ho_en : req_ho_ctrl[AHO_EN];
  wire [5:0] rec_ho_channel = ctl_rec_flushed ? regs_flushed_channel :
      req_ho_ctrl[AHO_CHANNEL_LSB+:CHANNEL_W];

  jnd_acq_record u_record (
      .clk           (clk),
      .rst_n         (rst_n),
      .ctl_rec_push  (ctl_rec_push),
      .ctl_rec_status(ctl_rec_status),
      .ctl_rec_full  (ctl_rec_full),
      .ctl_rec_stamp (ctl_rec_stamp),
      .ctl_rec_cached(ctl_rec_cached),
      .ctl_seq       (ctl_seq),
      .req_input     (rec_input),
      .req_log2n     (rec_log2n),
      .req_segments  (rec_segments),
      .req_ho_en     (rec_ho_en),
      .req_ho_channel(rec_ho_channel),
      .snap_stamp    (snap_stamp[AREC_STAMP_W-1:0]),
      .accum_peak    (accum_peak),
      .accum_second  (accum_second),
      .accum_lag     (accum_lag),
      .accum_fine    (accum_fine),
      .accum_shift   (accum_shift),
      .ho_start      (ho_start[AREC_STAMP_W-1:0]),
      .acq_valid     (acq_valid),
      .acq_data      (acq_data)
  );

endmodule
