// Time base: the divide-by-8 sample grid, the 64-bit cycle and sample counts,
// the measurement epoch, PPS and the time-mark capture. Adds wider than 32 bits
// are split into halves over the cycles of a sample, since each result is
// needed only once per sample, epoch or PPS edge. An epoch start that is
// already past at the arm is moved onto its grid by a serial remainder.
module jnd_timebase (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        time_mark,
    output wire        pps,
    input  wire [63:0] host_epoch_start,
    input  wire [31:0] host_epoch_period,
    input  wire        host_epoch_enable,
    input  wire        host_epoch_arm,
    input  wire [ 1:0] host_pps_next_wr,
    input  wire [31:0] host_pps_wdata,
    input  wire [31:0] host_pps_period,
    input  wire [31:0] host_pps_width,
    input  wire        host_pps_enable,
    output wire        tb_tick,
    output wire [ 2:0] tb_phase,
    output wire [63:0] tb_sample_count,
    output wire [63:0] tb_cycle_count,
    output wire        tb_epoch,
    output wire        tb_epoch_tick,
    output wire [63:0] tb_tmark_cycle,
    output wire [31:0] tb_tmark_count,
    output wire        tb_tmark_event,
    output wire [63:0] tb_pps_next
);

  `include "jnd_defs.vh"

  localparam [31:0] EPOCH_PERIOD_MIN = 32'd4096;
  localparam [31:0] PPS_PERIOD_MIN = 32'd8;
  localparam [32:0] TMARK_BACK = TMARK_LATENCY - 1;

  // A start that is not at least two samples ahead of the arm is treated as
  // past, and its first epoch is placed more than this many samples after the
  // arm, which leaves time for the 143 cycles of the sequence below.
  localparam [31:0] EPOCH_ARM_GUARD = 32'd24;

  // Sample phases of the split adds and the epoch compare
  localparam [2:0] PH_LOW = 3'd1;
  localparam [2:0] PH_HIGH = 3'd2;
  localparam [2:0] PH_TOP = 3'd3;
  localparam [2:0] PH_COMPARE = 3'd4;
  localparam [2:0] PH_LAST = 3'd7;

  // Arm sequence, one-hot. The 64-bit steps go a quarter per cycle.
  localparam integer ARM_DIFF_0 = 0;
  localparam integer ARM_DIFF_1 = 1;
  localparam integer ARM_DIFF_2 = 2;
  localparam integer ARM_DIFF_3 = 3;
  localparam integer ARM_DIST_0 = 4;
  localparam integer ARM_DIST_1 = 5;
  localparam integer ARM_DIST_2 = 6;
  localparam integer ARM_DIST_3 = 7;
  localparam integer ARM_STEP_LOW = 8;
  localparam integer ARM_STEP_HIGH = 9;
  localparam integer ARM_SPAN_LOW = 10;
  localparam integer ARM_SPAN_HIGH = 11;
  localparam integer ARM_NEXT_0 = 12;
  localparam integer ARM_NEXT_1 = 13;
  localparam integer ARM_NEXT_2 = 14;
  localparam integer ARM_NEXT_3 = 15;
  localparam integer ARM_STATES = 16;
  localparam [ARM_STATES-1:0] ARM_IDLE = {ARM_STATES{1'b0}};

  // Cycle counter
  reg [31:0] cycle_low_q;
  reg [31:0] cycle_high_q;
  reg        cycle_low_full_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_low_q      <= 32'd0;
      cycle_high_q     <= 32'd0;
      cycle_low_full_q <= 1'b0;
    end else begin
      cycle_low_q      <= cycle_low_q + 32'd1;
      cycle_low_full_q <= (cycle_low_q == 32'hFFFF_FFFE);
      if (cycle_low_full_q) begin
        cycle_high_q <= cycle_high_q + 32'd1;
      end
    end
  end

  assign tb_cycle_count  = {cycle_high_q, cycle_low_q};
  assign tb_phase        = cycle_low_q[SAMPLE_PHASE_W-1:0];
  assign tb_tick         = (tb_phase == 3'd0);
  assign tb_sample_count = {3'b000, cycle_high_q, cycle_low_q[31:3]};

  // Next sample count, for the epoch compare
  reg [63:0] sample_next_q;
  reg        sample_next_carry_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_next_q       <= 64'd1;
      sample_next_carry_q <= 1'b0;
    end else if (tb_phase == PH_LOW) begin
      {sample_next_carry_q, sample_next_q[31:0]} <= {1'b0, tb_sample_count[31:0]} + 33'd1;
    end else if (tb_phase == PH_HIGH) begin
      sample_next_q[63:32] <= tb_sample_count[63:32] + {31'd0, sample_next_carry_q};
    end
  end

  // Epoch schedule
  wire [          31:0] epoch_period_eff;
  reg  [          31:0] epoch_period_q;
  reg  [          63:0] epoch_next_q;
  reg                   epoch_armed_q;
  reg                   epoch_due_q;
  reg                   epoch_q;
  reg                   epoch_tick_q;
  reg                   epoch_add_q;
  reg                   epoch_add_carry_q;

  // Arm sequence state
  reg  [ARM_STATES-1:0] arm_state_q;
  reg  [          63:0] arm_start_q;
  reg  [          31:0] arm_period_q;
  reg  [          63:0] arm_ref_q;
  reg  [          63:0] arm_work_q;
  reg  [          32:0] arm_reach_q;
  reg  [          33:0] arm_rem_q;
  reg  [          16:0] arm_part_q;
  reg  [          32:0] arm_span_q;
  reg  [           5:0] arm_step_q;
  reg                   arm_carry_q;
  reg                   arm_reach_carry_q;
  reg                   arm_low_nonzero_q;
  wire [          33:0] arm_shifted;
  wire [          33:0] arm_operand;
  wire [          32:0] arm_base;
  wire [          32:0] arm_rem_inverse;
  wire [          16:0] arm_diff_0;
  wire [          16:0] arm_diff_1;
  wire [          16:0] arm_diff_2;
  wire [          16:0] arm_diff_3;
  wire [          16:0] arm_dist_0;
  wire [          16:0] arm_dist_1;
  wire [          16:0] arm_dist_2;
  wire [          15:0] arm_dist_3;
  wire [          16:0] arm_next_0;
  wire [          16:0] arm_next_1;
  wire [          16:0] arm_next_2;
  wire [          15:0] arm_next_3;
  wire                  arm_future;

  assign epoch_period_eff = (host_epoch_period < EPOCH_PERIOD_MIN) ? EPOCH_PERIOD_MIN :
      host_epoch_period;

  // Non-restoring remainder in two half-width steps per bit. The sign of the
  // partial remainder picks an add or a subtract of the period, and the last
  // sign folds into the span instead of a correction step.
  assign arm_shifted = {arm_rem_q[32:0], arm_work_q[63]};
  assign arm_operand = arm_rem_q[33] ? {2'b00, arm_period_q} : ~{2'b00, arm_period_q};
  assign arm_base = arm_rem_q[33] ? {1'b0, EPOCH_ARM_GUARD} : arm_reach_q;
  assign arm_rem_inverse = ~arm_rem_q[32:0];

  // Quarter steps: start - ref, guard - difference and ref + span. The
  // borrow or carry of each quarter waits in arm_carry_q for the next one.
  assign arm_diff_0 = {1'b0, arm_start_q[15:0]} - {1'b0, arm_ref_q[15:0]};
  assign arm_diff_1 = {1'b0, arm_start_q[31:16]} - {1'b0, arm_ref_q[31:16]} - {16'd0, arm_carry_q};
  assign arm_diff_2 = {1'b0, arm_start_q[47:32]} - {1'b0, arm_ref_q[47:32]} - {16'd0, arm_carry_q};
  assign arm_diff_3 = {1'b0, arm_start_q[63:48]} - {1'b0, arm_ref_q[63:48]} - {16'd0, arm_carry_q};
  assign arm_dist_0 = {1'b0, EPOCH_ARM_GUARD[15:0]} - {1'b0, arm_work_q[15:0]};
  assign arm_dist_1 = {1'b0, EPOCH_ARM_GUARD[31:16]} - {1'b0, arm_work_q[31:16]} -
      {16'd0, arm_carry_q};
  assign arm_dist_2 = 17'd0 - {1'b0, arm_work_q[47:32]} - {16'd0, arm_carry_q};
  assign arm_dist_3 = 16'd0 - arm_work_q[63:48] - {15'd0, arm_carry_q};
  assign arm_next_0 = {1'b0, arm_ref_q[15:0]} + {1'b0, arm_span_q[15:0]};
  assign arm_next_1 = {1'b0, arm_ref_q[31:16]} + {1'b0, arm_span_q[31:16]} + {16'd0, arm_carry_q};
  assign arm_next_2 = {1'b0, arm_ref_q[47:32]} + {16'd0, arm_span_q[32]} + {16'd0, arm_carry_q};
  assign arm_next_3 = arm_ref_q[63:48] + {15'd0, arm_carry_q};

  // The start is taken as it is when the difference is at least two and not
  // negative. We decide in the last difference quarter, since a decision any
  // later would miss the compare for a start two samples ahead of an arm in
  // phase 7.
  assign arm_future = !arm_diff_3[16] && (arm_diff_3[15:0] != 16'd0 || arm_low_nonzero_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      epoch_period_q    <= EPOCH_PERIOD_MIN;
      epoch_next_q      <= 64'd0;
      epoch_armed_q     <= 1'b0;
      epoch_due_q       <= 1'b0;
      epoch_q           <= 1'b0;
      epoch_tick_q      <= 1'b0;
      epoch_add_q       <= 1'b0;
      epoch_add_carry_q <= 1'b0;
      arm_state_q       <= ARM_IDLE;
      arm_start_q       <= 64'd0;
      arm_period_q      <= 32'd0;
      arm_ref_q         <= 64'd0;
      arm_work_q        <= 64'd0;
      arm_reach_q       <= 33'd0;
      arm_rem_q         <= 34'd0;
      arm_part_q        <= 17'd0;
      arm_span_q        <= 33'd0;
      arm_step_q        <= 6'd0;
      arm_carry_q       <= 1'b0;
      arm_reach_carry_q <= 1'b0;
      arm_low_nonzero_q <= 1'b0;
    end else begin
      // The period of a schedule is taken at its arm
      if (host_epoch_arm) begin
        epoch_period_q <= epoch_period_eff;
      end

      // Epoch sample flags, set for the eight cycles from the epoch tick. An
      // EPOCH_CTRL write in this cycle drops the epoch due next, as in the
      // other phases.
      if (tb_phase == PH_LAST) begin
        epoch_q      <= epoch_due_q && !host_epoch_arm;
        epoch_tick_q <= epoch_due_q && !host_epoch_arm;
        epoch_due_q  <= 1'b0;
        if (epoch_due_q) begin
          epoch_add_q <= 1'b1;
        end
      end else begin
        epoch_tick_q <= 1'b0;
      end

      if (tb_phase == PH_COMPARE) begin
        epoch_due_q <= epoch_armed_q && host_epoch_enable && (epoch_next_q == sample_next_q);
      end

      // Next epoch, one period on, in 16-bit pieces before the compare
      if (epoch_add_q && tb_phase == PH_LOW) begin
        {epoch_add_carry_q, epoch_next_q[15:0]} <= {1'b0, epoch_next_q[15:0]} +
            {1'b0, epoch_period_q[15:0]};
      end
      if (epoch_add_q && tb_phase == PH_HIGH) begin
        {epoch_add_carry_q, epoch_next_q[31:16]} <= {1'b0, epoch_next_q[31:16]} +
            {1'b0, epoch_period_q[31:16]} + {16'd0, epoch_add_carry_q};
      end
      if (epoch_add_q && tb_phase == PH_TOP) begin
        epoch_next_q[63:32] <= epoch_next_q[63:32] + {31'd0, epoch_add_carry_q};
        epoch_add_q <= 1'b0;
      end

      // Arm sequence
      arm_state_q <= ARM_IDLE;
      if (arm_state_q[ARM_DIFF_0]) begin
        {arm_carry_q, arm_work_q[15:0]} <= arm_diff_0;
        {arm_reach_carry_q, arm_reach_q[15:0]} <= {1'b0, arm_period_q[15:0]} +
            {1'b0, EPOCH_ARM_GUARD[15:0]};
        arm_state_q[ARM_DIFF_1] <= 1'b1;
      end
      if (arm_state_q[ARM_DIFF_1]) begin
        {arm_carry_q, arm_work_q[31:16]} <= arm_diff_1;
        arm_reach_q[32:16] <= {1'b0, arm_period_q[31:16]} + {1'b0, EPOCH_ARM_GUARD[31:16]} +
            {16'd0, arm_reach_carry_q};
        arm_state_q[ARM_DIFF_2] <= 1'b1;
      end
      if (arm_state_q[ARM_DIFF_2]) begin
        {arm_carry_q, arm_work_q[47:32]} <= arm_diff_2;
        arm_low_nonzero_q <= (arm_diff_2[15:0] != 16'd0) || (arm_work_q[31:1] != 31'd0);
        arm_state_q[ARM_DIFF_3] <= 1'b1;
      end
      if (arm_state_q[ARM_DIFF_3]) begin
        arm_work_q[63:48] <= arm_diff_3[15:0];
        if (arm_future) begin
          epoch_next_q  <= arm_start_q;
          epoch_armed_q <= 1'b1;
        end else begin
          arm_state_q[ARM_DIST_0] <= 1'b1;
        end
      end
      if (arm_state_q[ARM_DIST_0]) begin
        {arm_carry_q, arm_work_q[15:0]} <= arm_dist_0;
        arm_state_q[ARM_DIST_1] <= 1'b1;
      end
      if (arm_state_q[ARM_DIST_1]) begin
        {arm_carry_q, arm_work_q[31:16]} <= arm_dist_1;
        arm_state_q[ARM_DIST_2] <= 1'b1;
      end
      if (arm_state_q[ARM_DIST_2]) begin
        {arm_carry_q, arm_work_q[47:32]} <= arm_dist_2;
        arm_state_q[ARM_DIST_3] <= 1'b1;
      end
      if (arm_state_q[ARM_DIST_3]) begin
        arm_work_q[63:48] <= arm_dist_3;
        arm_rem_q <= 34'd0;
        arm_step_q <= 6'd0;
        arm_state_q[ARM_STEP_LOW] <= 1'b1;
      end
      if (arm_state_q[ARM_STEP_LOW]) begin
        {arm_carry_q, arm_part_q} <= {1'b0, arm_shifted[16:0]} + {1'b0, arm_operand[16:0]} +
            {17'd0, ~arm_rem_q[33]};
        arm_state_q[ARM_STEP_HIGH] <= 1'b1;
      end
      if (arm_state_q[ARM_STEP_HIGH]) begin
        arm_rem_q  <= {arm_shifted[33:17] + arm_operand[33:17] + {16'd0, arm_carry_q}, arm_part_q};
        arm_work_q <= {arm_work_q[62:0], 1'b0};
        arm_step_q <= arm_step_q + 6'd1;
        if (arm_step_q == 6'd63) begin
          arm_state_q[ARM_SPAN_LOW] <= 1'b1;
        end else begin
          arm_state_q[ARM_STEP_LOW] <= 1'b1;
        end
      end
      if (arm_state_q[ARM_SPAN_LOW]) begin
        {arm_carry_q, arm_span_q[16:0]} <= {1'b0, arm_base[16:0]} + {1'b0, arm_rem_inverse[16:0]} +
            18'd1;
        arm_state_q[ARM_SPAN_HIGH] <= 1'b1;
      end
      if (arm_state_q[ARM_SPAN_HIGH]) begin
        arm_span_q[32:17] <= arm_base[32:17] + arm_rem_inverse[32:17] + {15'd0, arm_carry_q};
        arm_state_q[ARM_NEXT_0] <= 1'b1;
      end
      if (arm_state_q[ARM_NEXT_0]) begin
        {arm_carry_q, arm_work_q[15:0]} <= arm_next_0;
        arm_state_q[ARM_NEXT_1] <= 1'b1;
      end
      if (arm_state_q[ARM_NEXT_1]) begin
        {arm_carry_q, arm_work_q[31:16]} <= arm_next_1;
        arm_state_q[ARM_NEXT_2] <= 1'b1;
      end
      if (arm_state_q[ARM_NEXT_2]) begin
        {arm_carry_q, arm_work_q[47:32]} <= arm_next_2;
        arm_state_q[ARM_NEXT_3] <= 1'b1;
      end
      if (arm_state_q[ARM_NEXT_3]) begin
        epoch_next_q  <= {arm_next_3, arm_work_q[47:0]};
        epoch_armed_q <= 1'b1;
      end

      // A write of EPOCH_CTRL drops the schedule and, when enabled, starts again
      if (host_epoch_arm) begin
        epoch_armed_q <= 1'b0;
        epoch_due_q   <= 1'b0;
        epoch_add_q   <= 1'b0;
        arm_start_q   <= host_epoch_start;
        arm_period_q  <= epoch_period_eff;
        arm_ref_q     <= tb_sample_count;
        arm_state_q   <= ARM_IDLE;
        if (host_epoch_enable) begin
          arm_state_q[ARM_DIFF_0] <= 1'b1;
        end
      end else if (!host_epoch_enable) begin
        epoch_armed_q <= 1'b0;
        epoch_due_q   <= 1'b0;
        arm_state_q   <= ARM_IDLE;
      end
    end
  end

  assign tb_epoch      = epoch_q;
  assign tb_epoch_tick = epoch_tick_q;

  // PPS
  reg  [31:0] pps_period_q;
  reg  [31:0] pps_width_q;
  reg         pps_enable_q;
  reg  [ 1:0] pps_write_q;
  reg  [31:0] pps_wdata_q;
  wire        pps_hit;
  reg  [63:0] pps_next_q;
  reg  [31:0] pps_sum_low_q;
  reg         pps_sum_carry_q;
  reg  [31:0] pps_high_plus_q;
  wire [16:0] pps_sum_0;
  wire [16:0] pps_sum_1_plain;
  wire [16:0] pps_sum_1_carry;
  reg  [ 1:0] pps_advance_q;
  reg         pps_q;
  reg  [31:0] pps_count_q;

  assign pps_hit = pps_enable_q && (tb_cycle_count == pps_next_q);

  // Carry-select sum of the lower word, with the upper word's increment
  // made beside it, so the update is a plain select
  assign pps_sum_0 = {1'b0, pps_next_q[15:0]} + {1'b0, pps_period_q[15:0]};
  assign pps_sum_1_plain = {1'b0, pps_next_q[31:16]} + {1'b0, pps_period_q[31:16]};
  assign pps_sum_1_carry = {1'b0, pps_next_q[31:16]} + {1'b0, pps_period_q[31:16]} + 17'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_period_q    <= PPS_PERIOD_MIN;
      pps_width_q     <= 32'd1;
      pps_enable_q    <= 1'b0;
      pps_write_q     <= 2'b00;
      pps_wdata_q     <= 32'd0;
      pps_next_q      <= 64'd0;
      pps_sum_low_q   <= 32'd0;
      pps_sum_carry_q <= 1'b0;
      pps_high_plus_q <= 32'd0;
      pps_advance_q   <= 2'd0;
      pps_q           <= 1'b0;
      pps_count_q     <= 32'd0;
    end else begin
      pps_period_q <= (host_pps_period < PPS_PERIOD_MIN) ? PPS_PERIOD_MIN : host_pps_period;
      pps_width_q  <= (host_pps_width == 32'd0) ? 32'd1 : host_pps_width;
      pps_enable_q <= host_pps_enable;
      pps_write_q  <= host_pps_next_wr;
      pps_wdata_q  <= host_pps_wdata;

      // Pulse
      if (!pps_enable_q) begin
        pps_q <= 1'b0;
      end else if (pps_hit) begin
        pps_q       <= 1'b1;
        pps_count_q <= 32'd1;
      end else if (pps_q) begin
        // At or past the width, so a width lowered in mid-pulse still ends it
        if (pps_count_q >= pps_width_q) begin
          pps_q <= 1'b0;
        end
        pps_count_q <= pps_count_q + 32'd1;
      end

      // Next edge, one period on. A host write cancels an advance under way.
      pps_advance_q <= {pps_advance_q[0], pps_hit};
      if (pps_advance_q[0]) begin
        pps_sum_low_q[15:0] <= pps_sum_0[15:0];
        {pps_sum_carry_q, pps_sum_low_q[31:16]} <= pps_sum_0[16] ? pps_sum_1_carry : pps_sum_1_plain;
        pps_high_plus_q <= pps_next_q[63:32] + 32'd1;
      end
      if (pps_write_q != 2'b00) begin
        if (pps_write_q[0]) begin
          pps_next_q[31:0] <= pps_wdata_q;
        end
        if (pps_write_q[1]) begin
          pps_next_q[63:32] <= pps_wdata_q;
        end
        pps_advance_q <= 2'b00;
      end else if (pps_advance_q[1]) begin
        pps_next_q <= {pps_sum_carry_q ? pps_high_plus_q : pps_next_q[63:32], pps_sum_low_q};
      end
    end
  end

  assign pps         = pps_q;
  assign tb_pps_next = pps_next_q;

  // Time mark
  wire        tmark_sync;
  wire        tmark_edge;
  reg         tmark_prev_q;
  reg         tmark_stage_q;
  reg  [31:0] tmark_stage_low_q;
  reg  [31:0] tmark_stage_high_q;
  reg         tmark_stage_borrow_q;
  reg  [63:0] tmark_cycle_q;
  reg  [31:0] tmark_count_q;
  reg         tmark_event_q;

  // The synchronizer reads high in reset and in cycle 0, and in cycle 1 gives
  // the input as sampled at edge 1, where reset ends. That sample is the
  // detector's first reference, so a mark already high when reset ends is not
  // counted and one that rises in cycle 0 is.
  jnd_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_tmark_sync (
      .clk   (clk),
      .rst_n (rst_n),
      .sync_d(time_mark),
      .sync_q(tmark_sync)
  );

  assign tmark_edge = tmark_sync && !tmark_prev_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tmark_prev_q         <= 1'b1;
      tmark_stage_q        <= 1'b0;
      tmark_stage_low_q    <= 32'd0;
      tmark_stage_high_q   <= 32'd0;
      tmark_stage_borrow_q <= 1'b0;
      tmark_cycle_q        <= 64'd0;
      tmark_count_q        <= 32'd0;
      tmark_event_q        <= 1'b0;
    end else begin
      tmark_prev_q  <= tmark_sync;

      // The edge shows in the first cycle with the second flop high, which is
      // TMARK_LATENCY - 1 cycles after the cycle TMARK names.
      tmark_stage_q <= tmark_edge;
      if (tmark_edge) begin
        {tmark_stage_borrow_q, tmark_stage_low_q} <= {1'b0, cycle_low_q} - TMARK_BACK;
        tmark_stage_high_q <= cycle_high_q;
      end

      tmark_event_q <= tmark_stage_q;
      if (tmark_stage_q) begin
        tmark_cycle_q <= {tmark_stage_high_q - {31'd0, tmark_stage_borrow_q}, tmark_stage_low_q};
        if (tmark_count_q != 32'hFFFF_FFFF) begin
          tmark_count_q <= tmark_count_q + 32'd1;
        end
      end
    end
  end

  assign tb_tmark_cycle = tmark_cycle_q;
  assign tb_tmark_count = tmark_count_q;
  assign tb_tmark_event = tmark_event_q;

endmodule
