// M065: the rate copy taken in every cycle but the start. The register window,
// the control, the unchanged resampler and the mutant beside it on the same
// controls, with the other acquisition units free and the snapshot macros cut
// out. Nothing is assumed but one state of both resamplers at the start.
//
// A start comes only while the resampler is idle with nothing in flight, and
// the control never pops the request FIFO while a snapshot is busy, so the
// rate, which the FIFO's read register holds, is stable from the start to the
// end of every snapshot (the acquisition checker asserts the first two in
// simulation, a_snap_start_idle and a_snap_no_pop). The mutant's copy then
// equals the start's copy whenever the NCO reads it, and every other register,
// output and port of the snapshot RAM agrees, so its read data does too.
// k-induction, k = 4.
module M065 (
    input logic        clk,
    input logic        rst_in_n,
    // Unit register bus
    input logic        unit_req_valid,
    input logic [ 1:0] unit_req_sel,
    input logic        unit_req_write,
    input logic [ 7:0] unit_req_addr,
    input logic [31:0] unit_req_wdata,
    // Answers of the other acquisition units
    input logic        ho_tpl_rd_valid,
    input logic [ 5:0] ho_tpl_rd_addr,
    input logic        cache_transform_start,
    input logic [ 7:0] cache_occupied,
    input logic [ 7:0] cache_memory,
    input logic        cache_transform_busy,
    input logic        cache_lookup_done,
    input logic        cache_hit,
    input logic        code_busy,
    input logic        feed_busy,
    input logic        feed_fft_valid,
    input logic        dif_busy,
    input logic        prod_busy,
    input logic        prod_fft_valid,
    input logic        dit_busy,
    input logic        accum_busy,
    input logic        ho_done,
    input logic [ 2:0] ho_status,
    // Sample grid, conditioned inputs and search reads
    input logic        tb_tick,
    input logic [63:0] tb_sample_count,
    input logic [35:0] cond_i,
    input logic [35:0] cond_q,
    input logic [ 5:0] cond_blank,
    input logic        feed_rd_valid,
    input logic [14:0] feed_rd_addr
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  // Reset in the first cycle, and again whenever the input asks
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  wire          rst_n = started && rst_in_n;

  // Register window
  logic         acq_rsp_valid;
  logic         acq_rsp_err;
  logic [ 31:0] acq_rsp_rdata;
  logic [  2:0] regs_fifo_level;
  logic         ctl_fifo_pop;
  logic [783:0] regs_fifo_head;
  logic         regs_flushed_waiting;
  logic         ctl_flushed_take;
  logic [ 15:0] regs_flushed_seq;
  logic [  2:0] regs_flushed_input;
  logic [  3:0] regs_flushed_log2n;
  logic [  5:0] regs_flushed_segments;
  logic         regs_flushed_ho_en;
  logic [  5:0] regs_flushed_channel;
  logic         regs_abort;
  logic         regs_flush;
  logic         regs_cache_clear;
  logic         regs_tpl_rd_ready;
  logic [ 31:0] regs_tpl_rd_data;
  logic         ctl_busy;
  logic [  2:0] ctl_stage;
  logic [ 15:0] ctl_seq;
  logic         ctl_rec_push;

  jnd_acq_regs u_regs (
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

  // Fields of the request in progress, as the engine takes them
  wire [31:0] req_cfg = regs_fifo_head[32*ACQW_CFG+:32];
  wire [31:0] req_rate = regs_fifo_head[32*ACQW_RATE+:32];
  wire [3:0] req_log2n = req_cfg[ACFG_LOG2N_LSB+:ACQ_LOG2N_W];
  wire [5:0] req_segments = req_cfg[ACFG_SEGMENTS_LSB+:ACQ_SEGMENTS_W];
  wire [17:0] req_points = {11'd0, ({1'b0, req_segments} + 7'd1)} << (req_log2n - 4'd1);

  // Control
  logic ctl_snap_start;
  logic ctl_snap_stop;
  logic snap_busy;
  logic snap_done;
  logic ctl_cache_lookup;
  logic ctl_cache_commit;
  logic ctl_cache_drop;
  logic ctl_code_start;
  logic ctl_code_stop;
  logic ctl_feed_transform;
  logic ctl_feed_search;
  logic ctl_feed_rerun;
  logic ctl_feed_abort;
  logic ctl_dif_flush;
  logic ctl_dit_flush;
  logic ctl_discard;
  logic ctl_accum_start;
  logic ctl_ho_go;
  logic ctl_ho_abort;
  logic ctl_rec_flushed;
  logic [2:0] ctl_rec_status;
  logic ctl_rec_full;
  logic ctl_rec_stamp;
  logic ctl_rec_cached;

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

  // The resampler, which the control waits on
  logic [63:0] snap_stamp;
  logic [31:0] snap_rd_data;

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


  logic [31:0] rate_prev;
  always_ff @(posedge clk) rate_prev <= req_rate;

  // Control states by what the resampler may be doing in them
  localparam logic [4:0] ST_IDLE = 5'd0;
  localparam logic [4:0] ST_READ = 5'd1;
  localparam logic [4:0] ST_CHECK = 5'd2;
  localparam logic [4:0] ST_RANGE = 5'd3;
  localparam logic [4:0] ST_START = 5'd4;
  localparam logic [4:0] ST_LOOKUP = 5'd5;
  localparam logic [4:0] ST_TRANSFORM = 5'd6;
  localparam logic [4:0] ST_TRANSFORM_DRAIN = 5'd7;
  localparam logic [4:0] ST_SNAPSHOT = 5'd8;
  localparam logic [4:0] ST_ABORT = 5'd14;
  localparam logic [4:0] ST_RECORD = 5'd15;
  localparam logic [4:0] ST_FLUSH_READ = 5'd16;
  localparam logic [4:0] ST_POP = 5'd17;
  localparam logic [4:0] ST_CHECK_SUM = 5'd18;

  wire [4:0] state = u_ctl.state;
  wire snapshot_states = (state == ST_LOOKUP) || (state == ST_TRANSFORM) ||
      (state == ST_TRANSFORM_DRAIN) || (state == ST_SNAPSHOT) || (state == ST_ABORT);
  wire request_states = (state == ST_READ) || (state == ST_FLUSH_READ) || (state == ST_CHECK) ||
      (state == ST_CHECK_SUM) || (state == ST_RANGE) || (state == ST_START);
  wire snap_idle = !snap_busy && !u_snap.snap_armed && !u_snap.snap_run;
  wire samples_settled = !u_snap.sample_s1 && !u_snap.add_s2 && !u_snap.dump_s2;
  wire points_settled = samples_settled && !u_snap.dump_s3 && !u_snap.point_s4 && !u_snap.write_s5;

  always_comb begin
    if (started) begin
      // A start comes with nothing in flight, and no pop while a snapshot is busy
      if (ctl_snap_start) begin
        assert (snap_idle && points_settled);
      end
      assert (!(ctl_fifo_pop && snap_busy));
      if (snap_busy && !ctl_snap_start) begin
        assert (req_rate == rate_prev);
      end

      // Induction strengthening: states, pulses and the resampler's flags
      if (ctl_snap_start) begin
        assert (state == ST_LOOKUP);
      end
      if (ctl_fifo_pop) begin
        assert (state == ST_POP);
      end
      if (!snapshot_states) begin
        assert (snap_idle && samples_settled);
      end
      if (state == ST_IDLE) begin
        assert (!u_snap.dump_s3);
      end
      if (request_states) begin
        assert (points_settled);
      end
      if (state == ST_POP) begin
        assert (!u_snap.dump_s3 && !u_snap.point_s4);
      end
      if (u_snap.snap_armed) begin
        assert (snap_busy && !u_snap.snap_run && !u_snap.snap_done && points_settled);
      end
      if (u_snap.snap_run || u_snap.sample_s1) begin
        assert (snap_busy);
      end
    end
  end

  // The mutant on the same controls
  logic        mut_snap_busy;
  logic        mut_snap_done;
  logic [63:0] mut_snap_stamp;
  logic [31:0] mut_snap_rd_data;

  jnd_acq_snap_mutant u_mut (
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
      .snap_busy      (mut_snap_busy),
      .snap_done      (mut_snap_done),
      .snap_stamp     (mut_snap_stamp),
      .feed_rd_valid  (feed_rd_valid),
      .feed_rd_addr   (feed_rd_addr),
      .snap_rd_data   (mut_snap_rd_data)
  );

  // One state at the start: the registers without a reset
  always_comb begin
    if (!started) begin
      assume (u_snap.stamp_base == u_mut.stamp_base);
      assume (u_snap.stamp_carry == u_mut.stamp_carry);
      assume (u_snap.snap_stamp == u_mut.snap_stamp);
      assume (u_snap.sample_i_s1 == u_mut.sample_i_s1);
      assume (u_snap.sample_q_s1 == u_mut.sample_q_s1);
      assume (u_snap.snap_rate == u_mut.snap_rate);
      assume (u_snap.sample_i_s2 == u_mut.sample_i_s2);
      assume (u_snap.sample_q_s2 == u_mut.sample_q_s2);
      assume (u_snap.dump_i_s3 == u_mut.dump_i_s3);
      assume (u_snap.dump_q_s3 == u_mut.dump_q_s3);
      assume (u_snap.point_s4_value == u_mut.point_s4_value);
      assume (u_snap.pack_word == u_mut.pack_word);
      assume (u_snap.write_addr_s5 == u_mut.write_addr_s5);
      assume (u_snap.write_data_s5 == u_mut.write_data_s5);
    end
  end

  always_comb begin
    if (started) begin
      // Outputs and the snapshot RAM's ports
      assert (snap_busy == mut_snap_busy);
      assert (snap_done == mut_snap_done);
      assert (snap_stamp == mut_snap_stamp);
      assert (u_snap.read_s1 == u_mut.read_s1);
      assert (u_snap.u_ram.ram_en == u_mut.u_ram.ram_en);
      assert (u_snap.u_ram.ram_we == u_mut.u_ram.ram_we);
      assert (u_snap.u_ram.ram_addr == u_mut.u_ram.ram_addr);
      assert (u_snap.u_ram.ram_wdata == u_mut.u_ram.ram_wdata);

      // Every other register but the rate copy
      assert (u_snap.snap_ticks_left == u_mut.snap_ticks_left);
      assert (u_snap.snap_armed == u_mut.snap_armed);
      assert (u_snap.snap_run == u_mut.snap_run);
      assert (u_snap.stamp_base == u_mut.stamp_base);
      assert (u_snap.stamp_low_s1 == u_mut.stamp_low_s1);
      assert (u_snap.stamp_high_s2 == u_mut.stamp_high_s2);
      assert (u_snap.stamp_carry == u_mut.stamp_carry);
      assert (u_snap.tick_d1 == u_mut.tick_d1);
      assert (u_snap.tick_d2 == u_mut.tick_d2);
      assert (u_snap.sample_s1 == u_mut.sample_s1);
      assert (u_snap.sample_i_s1 == u_mut.sample_i_s1);
      assert (u_snap.sample_q_s1 == u_mut.sample_q_s1);
      assert (u_snap.sum_i == u_mut.sum_i);
      assert (u_snap.sum_q == u_mut.sum_q);
      assert (u_snap.nco_phase == u_mut.nco_phase);
      assert (u_snap.add_s2 == u_mut.add_s2);
      assert (u_snap.dump_s2 == u_mut.dump_s2);
      assert (u_snap.sample_i_s2 == u_mut.sample_i_s2);
      assert (u_snap.sample_q_s2 == u_mut.sample_q_s2);
      assert (u_snap.dump_s3 == u_mut.dump_s3);
      assert (u_snap.dump_i_s3 == u_mut.dump_i_s3);
      assert (u_snap.dump_q_s3 == u_mut.dump_q_s3);
      assert (u_snap.point_s4 == u_mut.point_s4);
      assert (u_snap.point_s4_value == u_mut.point_s4_value);
      assert (u_snap.point_count == u_mut.point_count);
      assert (u_snap.pack_word == u_mut.pack_word);
      assert (u_snap.write_s5 == u_mut.write_s5);
      assert (u_snap.write_addr_s5 == u_mut.write_addr_s5);
      assert (u_snap.write_data_s5 == u_mut.write_data_s5);

      // The rate copies. The start's copy holds the rate through a busy
      // snapshot, and so does the mutant's from the second cycle after the
      // start on, which is before the first sample.
      if (u_snap.sample_s1) begin
        assert (!u_snap.stamp_low_s1);
        assert (u_snap.snap_rate == u_mut.snap_rate);
      end
      if (snap_busy) begin
        assert (u_snap.snap_rate == rate_prev);
      end
      if (snap_busy && !u_snap.stamp_low_s1) begin
        assert (u_mut.snap_rate == rate_prev);
      end
    end
  end

endmodule

// The snapshot macros, cut out: their read data is free
module fakeram7_2048x39 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [10:0] addr_in,
    input  logic [38:0] wd_in,
    output logic [38:0] rd_out
);
endmodule
