// Request sequencing. A request from the FIFO is checked, then the snapshot
// starts together with the cache lookup and, on a miss, the code transform.
// The search streams every cell and segment through both FFTs, the pipelines
// are drained once, the winning cell is searched again for the second peak,
// and the handoff unit decides and hands off. An abort lets the feed finish
// its frame with zeros and drains the pipelines before the record, and one
// that comes while a request is popped and read is held until the check.
// Requests removed by a flush get their records whenever the control is idle,
// ahead of the next pop.
module jnd_acq_ctl (
    input wire clk,
    input wire rst_n,

    // Request FIFO and commands
    input  wire [  2:0] regs_fifo_level,
    output reg          ctl_fifo_pop,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [783:0] regs_fifo_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         regs_flushed_waiting,
    output reg          ctl_flushed_take,
    input  wire [ 15:0] regs_flushed_seq,
    input  wire         regs_abort,
    input  wire         regs_flush,
    output wire         ctl_busy,
    output reg  [  2:0] ctl_stage,
    output reg  [ 15:0] ctl_seq,

    // Snapshot
    output reg  ctl_snap_start,
    output reg  ctl_snap_stop,
    input  wire snap_busy,
    input  wire snap_done,

    // Cache and code transform
    output reg  ctl_cache_lookup,
    input  wire cache_lookup_done,
    input  wire cache_hit,
    output reg  ctl_cache_commit,
    output reg  ctl_cache_drop,
    output reg  ctl_code_start,
    output reg  ctl_code_stop,
    input  wire code_busy,

    // Feed, pipelines and sums
    output reg  ctl_feed_transform,
    output reg  ctl_feed_search,
    output reg  ctl_feed_rerun,
    output reg  ctl_feed_abort,
    input  wire feed_busy,
    input  wire feed_fft_valid,
    input  wire dif_busy,
    output wire ctl_dif_flush,
    input  wire prod_busy,
    input  wire prod_fft_valid,
    input  wire dit_busy,
    output wire ctl_dit_flush,
    output reg  ctl_discard,
    output reg  ctl_accum_start,
    input  wire accum_busy,

    // Handoff and record
    output reg        ctl_ho_go,
    output wire       ctl_ho_abort,
    input  wire       ho_done,
    input  wire [2:0] ho_status,
    output reg        ctl_rec_push,
    output reg        ctl_rec_flushed,
    output reg  [2:0] ctl_rec_status,
    output reg        ctl_rec_full,
    output reg        ctl_rec_stamp,
    output reg        ctl_rec_cached
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_READ = 5'd1;
  localparam [4:0] ST_CHECK = 5'd2;
  localparam [4:0] ST_RANGE = 5'd3;
  localparam [4:0] ST_START = 5'd4;
  localparam [4:0] ST_LOOKUP = 5'd5;
  localparam [4:0] ST_TRANSFORM = 5'd6;
  localparam [4:0] ST_TRANSFORM_DRAIN = 5'd7;
  localparam [4:0] ST_SNAPSHOT = 5'd8;
  localparam [4:0] ST_SEARCH = 5'd9;
  localparam [4:0] ST_SEARCH_DRAIN = 5'd10;
  localparam [4:0] ST_RERUN = 5'd11;
  localparam [4:0] ST_RERUN_DRAIN = 5'd12;
  localparam [4:0] ST_DECIDE = 5'd13;
  localparam [4:0] ST_ABORT = 5'd14;
  localparam [4:0] ST_RECORD = 5'd15;
  localparam [4:0] ST_FLUSH_READ = 5'd16;
  localparam [4:0] ST_POP = 5'd17;
  localparam [4:0] ST_CHECK_SUM = 5'd18;

  // Fields of the request in progress
  wire [31:0] req_coarse = regs_fifo_head[32*ACQW_COARSE+:32];
  wire [7:0] req_coarse_count = regs_fifo_head[32*ACQW_CELLS+ACELLS_COARSE_LSB+:ACQ_COUNT_W];
  wire [3:0] req_log2n = regs_fifo_head[32*ACQW_CFG+ACFG_LOG2N_LSB+:ACQ_LOG2N_W];

  reg  [ 4:0] state;
  reg         lookup_pending;
  reg         stamp_taken;
  reg         drain_dif;
  reg         drain_dit;

  // Coarse range: the first and the last shift inside -N/2 .. N/2-1, with
  // the operands, the product and the sum in cycles of their own
  reg signed [ 8:0] coarse_steps_q;
  reg signed [15:0] coarse_step_q;
  reg signed [24:0] coarse_span;
  reg signed [24:0] coarse_last;
  wire signed [15:0] coarse_first = req_coarse[15:0];
  wire signed [15:0] coarse_step = req_coarse[31:16];
  wire signed [8:0] coarse_steps = {1'b0, req_coarse_count} - 9'sd1;
  wire signed [24:0] coarse_half = 25'sd1 <<< (req_log2n - 4'd1);
  wire coarse_ok = ($signed({{9{coarse_first[15]}}, coarse_first}) >= -coarse_half) &&
      ($signed({{9{coarse_first[15]}}, coarse_first}) < coarse_half) &&
      (coarse_last >= -coarse_half) && (coarse_last < coarse_half);

  always @(posedge clk) begin
    if (state == ST_READ) begin
      coarse_steps_q <= coarse_steps;
      coarse_step_q  <= coarse_step;
    end
    if (state == ST_CHECK) begin
      coarse_span <= coarse_steps_q * coarse_step_q;
    end
    if (state == ST_CHECK_SUM) begin
      coarse_last <= {{9{coarse_first[15]}}, coarse_first} + coarse_span;
    end
  end

  // Through a search both pipelines take a step every cycle, a point or else
  // a flush, so the inverse output runs without gaps and the surface buffer
  // can keep its fixed read and write cycles. After a replica frame or an
  // abort they drain by flush steps once no more points come.
  wire stepping = (state == ST_SEARCH) || (state == ST_SEARCH_DRAIN) || (state == ST_RERUN) ||
      (state == ST_RERUN_DRAIN);
  wire dif_quiet = drain_dif && !feed_busy && !feed_fft_valid && !code_busy && !ctl_feed_transform;
  wire dit_quiet = drain_dit && !dif_busy && !prod_busy && !prod_fft_valid;
  assign ctl_dif_flush = stepping ? !feed_fft_valid : (dif_quiet && dif_busy);
  assign ctl_dit_flush = stepping ? !prod_fft_valid : (dit_quiet && dit_busy);
  wire drained = !feed_busy && !dif_busy && !prod_busy && !dit_busy && !accum_busy &&
      !ctl_feed_search && !ctl_feed_rerun;

  // Abort. Before the read the request has no sequence number or fields in
  // the read register, so an abort in the pop or read cycle waits for the
  // check, which always follows.
  reg  abort_held;
  wire taking = ((state == ST_POP) && !ctl_rec_flushed) || (state == ST_READ);
  wire abort_now = (regs_abort || abort_held) && (state != ST_IDLE) && (state != ST_DECIDE) &&
      (state != ST_ABORT) && (state != ST_RECORD) && (state != ST_FLUSH_READ) &&
      (state != ST_POP) && (state != ST_READ);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_held <= 1'b0;
    end else if (regs_abort && taking) begin
      abort_held <= 1'b1;
    end else if (abort_now) begin
      abort_held <= 1'b0;
    end
  end

  assign ctl_ho_abort = regs_abort && (state == ST_DECIDE);
  assign ctl_busy = (state != ST_IDLE) || ctl_rec_push;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= ST_IDLE;
      lookup_pending     <= 1'b0;
      stamp_taken        <= 1'b0;
      drain_dif          <= 1'b0;
      drain_dit          <= 1'b0;
      ctl_fifo_pop       <= 1'b0;
      ctl_flushed_take   <= 1'b0;
      ctl_stage          <= ACQ_STAGE_IDLE;
      ctl_seq            <= 16'd0;
      ctl_snap_start     <= 1'b0;
      ctl_snap_stop      <= 1'b0;
      ctl_cache_lookup   <= 1'b0;
      ctl_cache_commit   <= 1'b0;
      ctl_cache_drop     <= 1'b0;
      ctl_code_start     <= 1'b0;
      ctl_code_stop      <= 1'b0;
      ctl_feed_transform <= 1'b0;
      ctl_feed_search    <= 1'b0;
      ctl_feed_rerun     <= 1'b0;
      ctl_feed_abort     <= 1'b0;
      ctl_discard        <= 1'b0;
      ctl_accum_start    <= 1'b0;
      ctl_ho_go          <= 1'b0;
      ctl_rec_push       <= 1'b0;
      ctl_rec_flushed    <= 1'b0;
      ctl_rec_status     <= ACQ_NOT_FOUND;
      ctl_rec_full       <= 1'b0;
      ctl_rec_stamp      <= 1'b0;
      ctl_rec_cached     <= 1'b0;
    end else begin
      ctl_fifo_pop     <= 1'b0;
      ctl_flushed_take <= 1'b0;
      ctl_snap_start   <= 1'b0;
      ctl_snap_stop    <= 1'b0;
      ctl_cache_lookup <= 1'b0;
      ctl_cache_commit <= 1'b0;
      ctl_cache_drop   <= 1'b0;
      ctl_code_start   <= 1'b0;
      ctl_code_stop    <= 1'b0;
      ctl_feed_search  <= 1'b0;
      ctl_feed_rerun   <= 1'b0;
      ctl_feed_abort   <= 1'b0;
      ctl_accum_start  <= 1'b0;
      ctl_ho_go        <= 1'b0;
      ctl_rec_push     <= 1'b0;

      if (cache_lookup_done) begin
        lookup_pending <= 1'b0;
      end

      if (abort_now) begin
        state          <= ST_ABORT;
        ctl_stage      <= ACQ_STAGE_ABORT;
        ctl_snap_stop  <= 1'b1;
        ctl_code_stop  <= 1'b1;
        ctl_feed_abort <= 1'b1;
        ctl_discard    <= 1'b1;
        drain_dif      <= 1'b1;
        drain_dit      <= 1'b1;
      end else begin
        case (state)
          ST_IDLE: begin
            // A flush in this cycle still moves the waiting requests
            ctl_stage <= ACQ_STAGE_IDLE;
            if (!regs_flush && regs_flushed_waiting) begin
              ctl_flushed_take <= 1'b1;
              ctl_rec_flushed  <= 1'b1;
              state            <= ST_POP;
            end else if (!regs_flush && regs_fifo_level != 3'd0) begin
              ctl_fifo_pop    <= 1'b1;
              ctl_rec_flushed <= 1'b0;
              state           <= ST_POP;
            end
          end
          ST_POP: state <= ctl_rec_flushed ? ST_FLUSH_READ : ST_READ;
          ST_FLUSH_READ: begin
            // The flushed request's fields arrive now; its record carries no stamp
            ctl_seq        <= regs_flushed_seq;
            ctl_rec_status <= ACQ_ABORTED;
            ctl_rec_full   <= 1'b0;
            ctl_rec_stamp  <= 1'b0;
            ctl_rec_cached <= 1'b0;
            state          <= ST_RECORD;
          end
          ST_READ: begin
            ctl_seq     <= regs_fifo_head[783:768];
            ctl_stage   <= ACQ_STAGE_SNAPSHOT;
            stamp_taken <= 1'b0;
            state       <= ST_CHECK;
          end
          ST_CHECK: state <= ST_CHECK_SUM;
          ST_CHECK_SUM: state <= ST_RANGE;
          ST_RANGE: begin
            if (!coarse_ok) begin
              ctl_rec_status <= ACQ_INVALID;
              ctl_rec_full   <= 1'b0;
              ctl_rec_stamp  <= 1'b0;
              ctl_rec_cached <= 1'b0;
              state          <= ST_RECORD;
            end else begin
              state <= ST_START;
            end
          end
          ST_START: begin
            ctl_snap_start   <= 1'b1;
            ctl_cache_lookup <= 1'b1;
            lookup_pending   <= 1'b1;
            stamp_taken      <= 1'b1;
            ctl_rec_cached   <= 1'b0;
            state            <= ST_LOOKUP;
          end
          ST_LOOKUP: begin
            if (cache_lookup_done) begin
              if (cache_hit) begin
                ctl_rec_cached <= 1'b1;
                state          <= ST_SNAPSHOT;
              end else begin
                ctl_code_start     <= 1'b1;
                ctl_feed_transform <= 1'b1;
                state              <= ST_TRANSFORM;
              end
            end
          end
          ST_TRANSFORM: begin
            // The replica frame is complete once the generator is idle again
            if (!code_busy && !ctl_code_start) begin
              ctl_feed_transform <= 1'b0;
              drain_dif          <= 1'b1;
              state              <= ST_TRANSFORM_DRAIN;
            end
          end
          ST_TRANSFORM_DRAIN: begin
            if (!dif_busy && !prod_busy && !ctl_feed_transform) begin
              drain_dif        <= 1'b0;
              ctl_cache_commit <= 1'b1;
              state            <= ST_SNAPSHOT;
            end
          end
          ST_SNAPSHOT: begin
            if (snap_done && !snap_busy) begin
              ctl_stage       <= ACQ_STAGE_SEARCH;
              ctl_accum_start <= 1'b1;
              ctl_feed_search <= 1'b1;
              state           <= ST_SEARCH;
            end
          end
          ST_SEARCH: begin
            if (!feed_busy && !ctl_feed_search) begin
              drain_dif <= 1'b1;
              drain_dit <= 1'b1;
              state     <= ST_SEARCH_DRAIN;
            end
          end
          ST_SEARCH_DRAIN: begin
            if (drained) begin
              drain_dif      <= 1'b0;
              drain_dit      <= 1'b0;
              ctl_stage      <= ACQ_STAGE_RERUN;
              ctl_feed_rerun <= 1'b1;
              state          <= ST_RERUN;
            end
          end
          ST_RERUN: begin
            if (!feed_busy && !ctl_feed_rerun) begin
              drain_dif <= 1'b1;
              drain_dit <= 1'b1;
              state     <= ST_RERUN_DRAIN;
            end
          end
          ST_RERUN_DRAIN: begin
            if (drained) begin
              drain_dif <= 1'b0;
              drain_dit <= 1'b0;
              ctl_stage <= ACQ_STAGE_HANDOFF;
              ctl_ho_go <= 1'b1;
              state     <= ST_DECIDE;
            end
          end
          ST_DECIDE: begin
            if (ho_done) begin
              ctl_rec_status <= ho_status;
              ctl_rec_full   <= (ho_status != ACQ_ABORTED);
              ctl_rec_stamp  <= 1'b1;
              if (ho_status == ACQ_ABORTED) begin
                ctl_rec_cached <= 1'b0;
              end
              state <= ST_RECORD;
            end
          end
          ST_ABORT: begin
            // The replica frame ends with zero points before the pipelines drain
            if (!code_busy) begin
              ctl_feed_transform <= 1'b0;
            end
            if (drained && !code_busy && !snap_busy && !lookup_pending && !cache_lookup_done &&
                !ctl_feed_transform) begin
              drain_dif      <= 1'b0;
              drain_dit      <= 1'b0;
              ctl_discard    <= 1'b0;
              ctl_cache_drop <= 1'b1;
              ctl_rec_status <= ACQ_ABORTED;
              ctl_rec_full   <= 1'b0;
              ctl_rec_stamp  <= stamp_taken;
              ctl_rec_cached <= 1'b0;
              state          <= ST_RECORD;
            end
          end
          ST_RECORD: begin
            ctl_rec_push <= 1'b1;
            state        <= ST_IDLE;
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

endmodule
