// Host interface: the AXI4-Lite slave with its register file, the requests to
// the units that own the channel, code RAM, loop and unit windows, the context
// port that host accesses share with handoff loads, and the interrupt block.
// The front end hands over one access at a time, the register file classifies
// it, and the sequencer answers it locally or waits for the owning unit.
module jnd_host (
    clk,
    rst_n,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_awready,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    s_axil_rready,
    irq,
    host_epoch_start,
    host_epoch_period,
    host_epoch_enable,
    host_epoch_arm,
    host_pps_next_wr,
    host_pps_wdata,
    host_pps_period,
    host_pps_width,
    host_pps_enable,
    tb_sample_count,
    tb_cycle_count,
    tb_tmark_cycle,
    tb_tmark_count,
    tb_tmark_event,
    tb_pps_next,
    host_cond_ctrl,
    host_cond_ctrl_wr,
    host_nco_rate,
    host_hist_addr,
    cond_strobe_phase,
    cond_strobe_seen,
    cond_miss_count,
    cond_double_count,
    cond_dc_i,
    cond_dc_q,
    cond_agc_sum_i,
    cond_agc_sum_q,
    cond_agc_seq,
    cond_hist_data,
    cond_ev_phase,
    cond_ev_miss,
    cond_ev_double,
    ctx_wr_valid,
    ctx_wr_ch,
    ctx_wr_word,
    ctx_wr_data,
    eng_ctx_wr_done,
    eng_ctx_wr_refused,
    ctx_rd_valid,
    ctx_rd_ch,
    ctx_rd_word,
    eng_ctx_rd_done,
    eng_ctx_rd_data,
    cmd_valid,
    cmd_ch,
    cmd_op,
    eng_cmd_done,
    eng_cmd_refused,
    eng_late,
    eng_stale,
    eng_sat,
    eng_spacing,
    host_mc_valid,
    host_mc_write,
    host_mc_addr,
    host_mc_wdata,
    host_mc_ready,
    host_mc_rsp_valid,
    host_mc_rdata,
    host_sc_valid,
    host_sc_write,
    host_sc_addr,
    host_sc_wdata,
    host_sc_ready,
    host_sc_rsp_valid,
    host_sc_rdata,
    prof_wr_valid,
    prof_addr,
    prof_wdata,
    prof_rdata,
    dbg_rd_valid,
    dbg_rd_ch,
    dbg_rd_word,
    dbg_rd_done,
    dbg_rd_data,
    loop_lock_loss,
    loop_lock_loss_ch,
    loop_dd_fallback,
    loop_dd_fallback_ch,
    unit_req_valid,
    unit_req_sel,
    unit_req_write,
    unit_req_addr,
    unit_req_wdata,
    unit_rsp_valid,
    unit_rsp_err,
    unit_rsp_rdata,
    acq_ho_valid,
    acq_ho_ch,
    acq_ho_words,
    host_ho_done,
    host_ho_result,
    meas_drop,
    blank_ev_sat,
    mon_ev_alarm,
    host_q_base,
    host_q_size,
    host_q_read_idx,
    host_q_enable,
    host_q_clear,
    dma_q_write_idx,
    dma_q_halted,
    dma_q_bresp,
    dma_q_drop_count,
    dma_q_done,
    dma_q_full_event,
    dma_axi_error
);

  parameter integer NUM_INPUTS = 6;
  parameter integer NUM_ENGINES = 8;
  parameter integer ACQ_EN = 1;
  parameter integer BLANKER_EN = 1;
  parameter integer NOTCH_EN = 1;
  parameter integer CODELESS_EN = 1;
  parameter integer ACQ_LOG2N_MAX = 15;

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer AXIL_STRB_W = AXIL_DATA_W / 8;
  localparam integer HO_WORDS_W = (CTX_RESTART_LAST + 1) * 32;
  localparam integer CTX_OP_W = 2;

  input wire clk;
  input wire rst_n;

  // AXI4-Lite slave
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr;
  input wire [2:0] s_axil_awprot;
  input wire s_axil_awvalid;
  output wire s_axil_awready;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata;
  input wire [AXIL_STRB_W-1:0] s_axil_wstrb;
  input wire s_axil_wvalid;
  output wire s_axil_wready;
  output wire [1:0] s_axil_bresp;
  output wire s_axil_bvalid;
  input wire s_axil_bready;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr;
  input wire [2:0] s_axil_arprot;
  input wire s_axil_arvalid;
  output wire s_axil_arready;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata;
  output wire [1:0] s_axil_rresp;
  output wire s_axil_rvalid;
  input wire s_axil_rready;

  output wire [NUM_IRQ-1:0] irq;

  // Time base
  output wire [SAMPLE_COUNT_W-1:0] host_epoch_start;
  output wire [AXIL_DATA_W-1:0] host_epoch_period;
  output wire host_epoch_enable;
  output wire host_epoch_arm;
  output wire [1:0] host_pps_next_wr;
  output wire [AXIL_DATA_W-1:0] host_pps_wdata;
  output wire [AXIL_DATA_W-1:0] host_pps_period;
  output wire [AXIL_DATA_W-1:0] host_pps_width;
  output wire host_pps_enable;
  input wire [SAMPLE_COUNT_W-1:0] tb_sample_count;
  input wire [CYCLE_COUNT_W-1:0] tb_cycle_count;
  input wire [CYCLE_COUNT_W-1:0] tb_tmark_cycle;
  input wire [AXIL_DATA_W-1:0] tb_tmark_count;
  input wire tb_tmark_event;
  input wire [CYCLE_COUNT_W-1:0] tb_pps_next;

  // Conditioning, element k of each vector for input k
  output wire [MAX_INPUTS*AXIL_DATA_W-1:0] host_cond_ctrl;
  output wire [MAX_INPUTS-1:0] host_cond_ctrl_wr;
  output wire [MAX_INPUTS*COND_NCO_W-1:0] host_nco_rate;
  output wire [MAX_INPUTS*HIST_ADDR_W-1:0] host_hist_addr;
  input wire [STROBE_PHASES_W-1:0] cond_strobe_phase;
  input wire [MAX_INPUTS-1:0] cond_strobe_seen;
  input wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_miss_count;
  input wire [MAX_INPUTS*STROBE_COUNT_W-1:0] cond_double_count;
  input wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_i;
  input wire [MAX_INPUTS*DC_ACC_W-1:0] cond_dc_q;
  input wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_i;
  input wire [MAX_INPUTS*AGC_SUM_W-1:0] cond_agc_sum_q;
  input wire [MAX_INPUTS*AXIL_DATA_W-1:0] cond_agc_seq;
  input wire [MAX_INPUTS*HIST_COUNT_W-1:0] cond_hist_data;
  input wire [MAX_INPUTS-1:0] cond_ev_phase;
  input wire [MAX_INPUTS-1:0] cond_ev_miss;
  input wire [MAX_INPUTS-1:0] cond_ev_double;

  // Engines
  output wire ctx_wr_valid;
  output wire [CHANNEL_W-1:0] ctx_wr_ch;
  output wire [CTX_WORD_W-1:0] ctx_wr_word;
  output wire [AXIL_DATA_W-1:0] ctx_wr_data;
  input wire eng_ctx_wr_done;
  input wire eng_ctx_wr_refused;
  output wire ctx_rd_valid;
  output wire [CHANNEL_W-1:0] ctx_rd_ch;
  output wire [CTX_WORD_W-1:0] ctx_rd_word;
  input wire eng_ctx_rd_done;
  input wire [AXIL_DATA_W-1:0] eng_ctx_rd_data;
  output wire cmd_valid;
  output wire [CHANNEL_W-1:0] cmd_ch;
  output wire [CMD_W-1:0] cmd_op;
  input wire eng_cmd_done;
  input wire eng_cmd_refused;
  input wire [NUM_ENGINES-1:0] eng_late;
  input wire [NUM_ENGINES-1:0] eng_stale;
  input wire [NUM_ENGINES-1:0] eng_sat;
  input wire [NUM_ENGINES-1:0] eng_spacing;

  // Code RAMs
  output wire host_mc_valid;
  output wire host_mc_write;
  output wire [MCODE_ADDR_W-1:0] host_mc_addr;
  output wire [MCODE_WORD_W-1:0] host_mc_wdata;
  input wire host_mc_ready;
  input wire host_mc_rsp_valid;
  input wire [MCODE_WORD_W-1:0] host_mc_rdata;
  output wire host_sc_valid;
  output wire host_sc_write;
  output wire [SCODE_ADDR_W-1:0] host_sc_addr;
  output wire [SCODE_WORD_W-1:0] host_sc_wdata;
  input wire host_sc_ready;
  input wire host_sc_rsp_valid;
  input wire [SCODE_WORD_W-1:0] host_sc_rdata;

  // Loop
  output wire prof_wr_valid;
  output wire [PROF_ADDR_W-1:0] prof_addr;
  output wire [AXIL_DATA_W-1:0] prof_wdata;
  input wire [AXIL_DATA_W-1:0] prof_rdata;
  output wire dbg_rd_valid;
  output wire [CHANNEL_W-1:0] dbg_rd_ch;
  output wire [DBG_WORD_W-1:0] dbg_rd_word;
  input wire dbg_rd_done;
  input wire [AXIL_DATA_W-1:0] dbg_rd_data;
  input wire loop_lock_loss;
  input wire [CHANNEL_W-1:0] loop_lock_loss_ch;
  input wire loop_dd_fallback;
  input wire [CHANNEL_W-1:0] loop_dd_fallback_ch;

  // Unit register bus
  output wire unit_req_valid;
  output wire [UNIT_SEL_W-1:0] unit_req_sel;
  output wire unit_req_write;
  output wire [UNIT_ADDR_W-1:0] unit_req_addr;
  output wire [AXIL_DATA_W-1:0] unit_req_wdata;
  input wire unit_rsp_valid;
  input wire unit_rsp_err;
  input wire [AXIL_DATA_W-1:0] unit_rsp_rdata;

  // Handoff load
  input wire acq_ho_valid;
  input wire [CHANNEL_W-1:0] acq_ho_ch;
  input wire [HO_WORDS_W-1:0] acq_ho_words;
  output wire host_ho_done;
  output wire [HO_RESULT_W-1:0] host_ho_result;

  // Unit events
  input wire meas_drop;
  input wire [MAX_INPUTS-1:0] blank_ev_sat;
  input wire mon_ev_alarm;

  // DMA
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_base;
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_size;
  output wire [NUM_QUEUES*AXI_ADDR_W-1:0] host_q_read_idx;
  output wire [NUM_QUEUES-1:0] host_q_enable;
  output wire [NUM_QUEUES-1:0] host_q_clear;
  input wire [NUM_QUEUES*AXI_ADDR_W-1:0] dma_q_write_idx;
  input wire [NUM_QUEUES-1:0] dma_q_halted;
  input wire [NUM_QUEUES*2-1:0] dma_q_bresp;
  input wire [NUM_QUEUES*AXIL_DATA_W-1:0] dma_q_drop_count;
  input wire [NUM_QUEUES-1:0] dma_q_done;
  input wire dma_q_full_event;
  input wire dma_axi_error;

  // Units present in the build, by unit window
  localparam [3:0] UNIT_PRESENT = {CODELESS_EN != 0, NOTCH_EN != 0, BLANKER_EN != 0, ACQ_EN != 0};
  localparam integer CAPS_INT = (NUM_ENGINES << CAPS_ENGINES_LSB) +
      ((NOTCH_EN != 0) ? (1 << CAPS_NOTCH) : 0) +
      ((CODELESS_EN != 0) ? (1 << CAPS_CODELESS) : 0) +
      ((ACQ_EN != 0) ? (1 << CAPS_ACQ) : 0) +
      ((BLANKER_EN != 0) ? (1 << CAPS_BLANKER) : 0) +
      (1 << CAPS_LOOP) + (1 << CAPS_DMA) + ((ACQ_LOG2N_MAX - CAPS_ACQ_LOG2N_BASE) << CAPS_ACQ_LOG2N_LSB) +
      (NUM_INPUTS << CAPS_INPUTS_LSB);
  localparam [31:0] CAPS_VALUE = CAPS_INT;

  // AXI4-Lite front end
  wire                   acc_start;
  wire                   acc_write;
  wire [AXIL_ADDR_W-1:0] acc_addr;
  wire [AXIL_DATA_W-1:0] acc_wdata;
  wire [AXIL_STRB_W-1:0] acc_wstrb;
  wire                   acc_done;
  wire                   acc_error;
  wire [AXIL_DATA_W-1:0] acc_rdata;

  jnd_host_axil u_axil (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_axil_awaddr (s_axil_awaddr),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata  (s_axil_wdata),
      .s_axil_wstrb  (s_axil_wstrb),
      .s_axil_wvalid (s_axil_wvalid),
      .s_axil_wready (s_axil_wready),
      .s_axil_bresp  (s_axil_bresp),
      .s_axil_bvalid (s_axil_bvalid),
      .s_axil_bready (s_axil_bready),
      .s_axil_araddr (s_axil_araddr),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata  (s_axil_rdata),
      .s_axil_rresp  (s_axil_rresp),
      .s_axil_rvalid (s_axil_rvalid),
      .s_axil_rready (s_axil_rready),
      .acc_start     (acc_start),
      .acc_write     (acc_write),
      .acc_addr      (acc_addr),
      .acc_wdata     (acc_wdata),
      .acc_wstrb     (acc_wstrb),
      .acc_done      (acc_done),
      .acc_error     (acc_error),
      .acc_rdata     (acc_rdata)
  );

  // Register file
  wire [ HOST_KIND_W-1:0] regs_kind;
  wire [ AXIL_DATA_W-1:0] regs_rdata;
  wire [ AXIL_DATA_W-1:0] regs_capture;
  wire [MCODE_ADDR_W-1:0] regs_mcode_addr_q;
  wire [ AXIL_DATA_W-1:0] regs_mcode_wr_hi_q;
  wire [SCODE_ADDR_W-1:0] regs_scode_addr_q;
  wire [ AXIL_DATA_W-1:0] regs_scode_wr_hi_q;
  wire [   CHANNEL_W-1:0] regs_dbg_ch_q;
  wire [  DBG_WORD_W-1:0] regs_dbg_word_q;
  wire [ AXIL_DATA_W-1:0] regs_int_enable_q;
  wire                    regs_int_clear_q;
  wire [ AXIL_DATA_W-1:0] regs_int_clear_bits_q;
  wire                    seq_local_write;
  wire                    seq_local_read;
  wire [ AXIL_DATA_W-1:0] seq_rdata_q;
  wire [ AXIL_DATA_W-1:0] seq_capture_q;
  wire                    seq_mc_done;
  wire                    seq_sc_done;
  wire                    seq_cmd_refused;
  wire [ AXIL_DATA_W-1:0] ev_int_status;
  wire [ AXIL_DATA_W-1:0] ev_late_count;
  wire [ AXIL_DATA_W-1:0] ev_stale_count;
  wire [ AXIL_DATA_W-1:0] ev_refused_count;
  wire [ AXIL_DATA_W-1:0] ev_epoch_drop_count;
  wire [ AXIL_DATA_W-1:0] ev_lock_loss_count;
  wire [   CHANNEL_W-1:0] ev_lock_loss_channel;
  wire [ AXIL_DATA_W-1:0] ev_spacing_count;
  wire [ AXIL_DATA_W-1:0] ev_dd_fallback_count;
  wire [   CHANNEL_W-1:0] ev_dd_fallback_channel;

  jnd_host_regs #(
      .NUM_INPUTS  (NUM_INPUTS),
      .NUM_ENGINES (NUM_ENGINES),
      .UNIT_PRESENT(UNIT_PRESENT),
      .CAPS_VALUE  (CAPS_VALUE)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .acc_write             (acc_write),
      .acc_addr              (acc_addr),
      .acc_wdata             (acc_wdata),
      .acc_wstrb             (acc_wstrb),
      .regs_kind             (regs_kind),
      .regs_rdata            (regs_rdata),
      .regs_capture          (regs_capture),
      .seq_local_write       (seq_local_write),
      .seq_local_read        (seq_local_read),
      .seq_rdata_q           (seq_rdata_q),
      .seq_capture_q         (seq_capture_q),
      .seq_mc_done           (seq_mc_done),
      .seq_sc_done           (seq_sc_done),
      .host_mc_rdata_hi      (host_mc_rdata[MCODE_WORD_W-1:AXIL_DATA_W]),
      .host_sc_rdata_hi      (host_sc_rdata[SCODE_WORD_W-1:AXIL_DATA_W]),
      .regs_mcode_addr_q     (regs_mcode_addr_q),
      .regs_mcode_wr_hi_q    (regs_mcode_wr_hi_q),
      .regs_scode_addr_q     (regs_scode_addr_q),
      .regs_scode_wr_hi_q    (regs_scode_wr_hi_q),
      .regs_dbg_ch_q         (regs_dbg_ch_q),
      .regs_dbg_word_q       (regs_dbg_word_q),
      .ev_int_status         (ev_int_status),
      .ev_late_count         (ev_late_count),
      .ev_stale_count        (ev_stale_count),
      .ev_refused_count      (ev_refused_count),
      .ev_epoch_drop_count   (ev_epoch_drop_count),
      .ev_lock_loss_count    (ev_lock_loss_count),
      .ev_lock_loss_channel  (ev_lock_loss_channel),
      .ev_spacing_count      (ev_spacing_count),
      .ev_dd_fallback_count  (ev_dd_fallback_count),
      .ev_dd_fallback_channel(ev_dd_fallback_channel),
      .regs_int_enable_q     (regs_int_enable_q),
      .regs_int_clear_q      (regs_int_clear_q),
      .regs_int_clear_bits_q (regs_int_clear_bits_q),
      .host_epoch_start      (host_epoch_start),
      .host_epoch_period     (host_epoch_period),
      .host_epoch_enable     (host_epoch_enable),
      .host_epoch_arm        (host_epoch_arm),
      .host_pps_next_wr      (host_pps_next_wr),
      .host_pps_wdata        (host_pps_wdata),
      .host_pps_period       (host_pps_period),
      .host_pps_width        (host_pps_width),
      .host_pps_enable       (host_pps_enable),
      .tb_sample_count       (tb_sample_count),
      .tb_cycle_count        (tb_cycle_count),
      .tb_tmark_cycle        (tb_tmark_cycle),
      .tb_tmark_count        (tb_tmark_count),
      .tb_pps_next           (tb_pps_next),
      .host_cond_ctrl        (host_cond_ctrl),
      .host_cond_ctrl_wr     (host_cond_ctrl_wr),
      .host_nco_rate         (host_nco_rate),
      .host_hist_addr        (host_hist_addr),
      .cond_strobe_phase     (cond_strobe_phase),
      .cond_strobe_seen      (cond_strobe_seen),
      .cond_miss_count       (cond_miss_count),
      .cond_double_count     (cond_double_count),
      .cond_dc_i             (cond_dc_i),
      .cond_dc_q             (cond_dc_q),
      .cond_agc_sum_i        (cond_agc_sum_i),
      .cond_agc_sum_q        (cond_agc_sum_q),
      .cond_agc_seq          (cond_agc_seq),
      .cond_hist_data        (cond_hist_data),
      .host_q_base           (host_q_base),
      .host_q_size           (host_q_size),
      .host_q_read_idx       (host_q_read_idx),
      .host_q_enable         (host_q_enable),
      .host_q_clear          (host_q_clear),
      .dma_q_write_idx       (dma_q_write_idx),
      .dma_q_halted          (dma_q_halted),
      .dma_q_bresp           (dma_q_bresp),
      .dma_q_drop_count      (dma_q_drop_count)
  );

  // Sequencer
  wire                   seq_ctx_req;
  wire [   CTX_OP_W-1:0] seq_ctx_op;
  wire [  CHANNEL_W-1:0] seq_ctx_ch;
  wire [ CTX_WORD_W-1:0] seq_ctx_word;
  wire [      CMD_W-1:0] seq_ctx_cmd;
  wire                   seq_ctx_abort;
  wire                   ctx_host_grant;
  wire                   ctx_host_done;
  wire                   ctx_host_error;
  wire [AXIL_DATA_W-1:0] ctx_host_rdata;

  jnd_host_seq u_seq (
      .clk               (clk),
      .rst_n             (rst_n),
      .acc_start         (acc_start),
      .acc_write         (acc_write),
      .acc_addr          (acc_addr),
      .acc_wdata         (acc_wdata),
      .acc_wstrb         (acc_wstrb),
      .acc_done          (acc_done),
      .acc_error         (acc_error),
      .acc_rdata         (acc_rdata),
      .regs_kind         (regs_kind),
      .regs_rdata        (regs_rdata),
      .regs_capture      (regs_capture),
      .regs_mcode_addr_q (regs_mcode_addr_q),
      .regs_mcode_wr_hi_q(regs_mcode_wr_hi_q),
      .regs_scode_addr_q (regs_scode_addr_q),
      .regs_scode_wr_hi_q(regs_scode_wr_hi_q),
      .regs_dbg_ch_q     (regs_dbg_ch_q),
      .regs_dbg_word_q   (regs_dbg_word_q),
      .seq_local_write   (seq_local_write),
      .seq_local_read    (seq_local_read),
      .seq_rdata_q       (seq_rdata_q),
      .seq_capture_q     (seq_capture_q),
      .seq_mc_done       (seq_mc_done),
      .seq_sc_done       (seq_sc_done),
      .seq_cmd_refused   (seq_cmd_refused),
      .seq_ctx_req       (seq_ctx_req),
      .seq_ctx_op        (seq_ctx_op),
      .seq_ctx_ch        (seq_ctx_ch),
      .seq_ctx_word      (seq_ctx_word),
      .seq_ctx_cmd       (seq_ctx_cmd),
      .seq_ctx_abort     (seq_ctx_abort),
      .ctx_host_grant    (ctx_host_grant),
      .ctx_host_done     (ctx_host_done),
      .ctx_host_error    (ctx_host_error),
      .ctx_host_rdata    (ctx_host_rdata),
      .host_mc_valid     (host_mc_valid),
      .host_mc_write     (host_mc_write),
      .host_mc_addr      (host_mc_addr),
      .host_mc_wdata     (host_mc_wdata),
      .host_mc_ready     (host_mc_ready),
      .host_mc_rsp_valid (host_mc_rsp_valid),
      .host_mc_rdata_lo  (host_mc_rdata[AXIL_DATA_W-1:0]),
      .host_sc_valid     (host_sc_valid),
      .host_sc_write     (host_sc_write),
      .host_sc_addr      (host_sc_addr),
      .host_sc_wdata     (host_sc_wdata),
      .host_sc_ready     (host_sc_ready),
      .host_sc_rsp_valid (host_sc_rsp_valid),
      .host_sc_rdata_lo  (host_sc_rdata[AXIL_DATA_W-1:0]),
      .prof_wr_valid     (prof_wr_valid),
      .prof_addr         (prof_addr),
      .prof_wdata        (prof_wdata),
      .prof_rdata        (prof_rdata),
      .dbg_rd_valid      (dbg_rd_valid),
      .dbg_rd_ch         (dbg_rd_ch),
      .dbg_rd_word       (dbg_rd_word),
      .dbg_rd_done       (dbg_rd_done),
      .dbg_rd_data       (dbg_rd_data),
      .unit_req_valid    (unit_req_valid),
      .unit_req_sel      (unit_req_sel),
      .unit_req_write    (unit_req_write),
      .unit_req_addr     (unit_req_addr),
      .unit_req_wdata    (unit_req_wdata),
      .unit_rsp_valid    (unit_rsp_valid),
      .unit_rsp_err      (unit_rsp_err),
      .unit_rsp_rdata    (unit_rsp_rdata)
  );

  // Context port and handoff loads
  jnd_host_ctx #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_ctx (
      .clk               (clk),
      .rst_n             (rst_n),
      .seq_ctx_req       (seq_ctx_req),
      .seq_ctx_op        (seq_ctx_op),
      .seq_ctx_ch        (seq_ctx_ch),
      .seq_ctx_word      (seq_ctx_word),
      .seq_ctx_wdata     (acc_wdata),
      .seq_ctx_cmd       (seq_ctx_cmd),
      .seq_ctx_abort     (seq_ctx_abort),
      .ctx_host_grant    (ctx_host_grant),
      .ctx_host_done     (ctx_host_done),
      .ctx_host_error    (ctx_host_error),
      .ctx_host_rdata    (ctx_host_rdata),
      .acq_ho_valid      (acq_ho_valid),
      .acq_ho_ch         (acq_ho_ch),
      .acq_ho_words      (acq_ho_words),
      .host_ho_done      (host_ho_done),
      .host_ho_result    (host_ho_result),
      .ctx_wr_valid      (ctx_wr_valid),
      .ctx_wr_ch         (ctx_wr_ch),
      .ctx_wr_word       (ctx_wr_word),
      .ctx_wr_data       (ctx_wr_data),
      .eng_ctx_wr_done   (eng_ctx_wr_done),
      .eng_ctx_wr_refused(eng_ctx_wr_refused),
      .ctx_rd_valid      (ctx_rd_valid),
      .ctx_rd_ch         (ctx_rd_ch),
      .ctx_rd_word       (ctx_rd_word),
      .eng_ctx_rd_done   (eng_ctx_rd_done),
      .eng_ctx_rd_data   (eng_ctx_rd_data),
      .cmd_valid         (cmd_valid),
      .cmd_ch            (cmd_ch),
      .cmd_op            (cmd_op),
      .eng_cmd_done      (eng_cmd_done),
      .eng_cmd_refused   (eng_cmd_refused)
  );

  // Interrupts and counters
  jnd_host_events #(
      .NUM_ENGINES(NUM_ENGINES)
  ) u_events (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .eng_late              (eng_late),
      .eng_stale             (eng_stale),
      .eng_sat               (eng_sat),
      .eng_spacing           (eng_spacing),
      .meas_drop             (meas_drop),
      .loop_lock_loss        (loop_lock_loss),
      .loop_lock_loss_ch     (loop_lock_loss_ch),
      .loop_dd_fallback      (loop_dd_fallback),
      .loop_dd_fallback_ch   (loop_dd_fallback_ch),
      .cond_ev_phase         (cond_ev_phase),
      .cond_ev_miss          (cond_ev_miss),
      .cond_ev_double        (cond_ev_double),
      .blank_ev_sat          (blank_ev_sat),
      .mon_ev_alarm          (mon_ev_alarm),
      .tb_tmark_event        (tb_tmark_event),
      .dma_q_done            (dma_q_done),
      .dma_q_full_event      (dma_q_full_event),
      .dma_axi_error         (dma_axi_error),
      .seq_cmd_refused       (seq_cmd_refused),
      .regs_int_clear_q      (regs_int_clear_q),
      .regs_int_clear_bits_q (regs_int_clear_bits_q),
      .regs_int_enable_q     (regs_int_enable_q),
      .ev_int_status         (ev_int_status),
      .ev_late_count         (ev_late_count),
      .ev_stale_count        (ev_stale_count),
      .ev_refused_count      (ev_refused_count),
      .ev_epoch_drop_count   (ev_epoch_drop_count),
      .ev_lock_loss_count    (ev_lock_loss_count),
      .ev_lock_loss_channel  (ev_lock_loss_channel),
      .ev_spacing_count      (ev_spacing_count),
      .ev_dd_fallback_count  (ev_dd_fallback_count),
      .ev_dd_fallback_channel(ev_dd_fallback_channel),
      .irq                   (irq)
  );

  // Protection bits are ignored
  wire host_unused_inputs = (^s_axil_awprot) ^ (^s_axil_arprot);

endmodule
