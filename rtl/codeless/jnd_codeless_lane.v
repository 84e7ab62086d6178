// One lane of the codeless delay bank: seven delays, 7*LANE to 7*LANE + 6,
// visited one per cycle in the first seven cycles of each sample window. A
// visit reads the delay's chip and integration sums, detects the chip end,
// squares the finished chip and writes everything back within seven cycles,
// before the same delay is visited for the next sample.
module jnd_codeless_lane #(
    parameter integer LANE = 0
) (
    input wire clk,
    input wire rst_n,

    input wire [ 2:0] bank_step,
    input wire        bank_valid,
    input wire        bank_start,
    input wire        bank_dump,
    input wire [31:0] bank_pp,
    input wire [10:0] bank_wi,
    input wire [10:0] bank_wq,
    input wire [ 5:0] bank_sc_half,
    input wire        bank_cos,
    input wire [ 3:0] bank_chip_shift,
    input wire [31:0] bank_spacing,
    input wire [31:0] bank_offset_base,
    input wire        bank_reload,

    output reg         lane_dump_valid,
    output reg  [ 4:0] lane_dump_delay,
    output reg  [47:0] lane_dump_sr,
    output reg  [47:0] lane_dump_si,
    output reg         lane_dump_sat,
    output wire [23:0] lane_prompt_chips
);

  `include "jnd_defs.vh"

  localparam integer GROUPS = 7;
  localparam integer PROMPT_GROUP = MON_PROMPT - GROUPS * LANE;
  localparam integer CHIP_ACC_W = MON_CHIP_ACC_W;
  localparam integer SUM_W = MON_SUM_W;
  localparam integer HALF_W = SUM_W / 2;
  localparam signed [CHIP_ACC_W-1:0] CHIP_ACC_MAX = {1'b0, {(CHIP_ACC_W - 1) {1'b1}}};
  localparam signed [CHIP_ACC_W-1:0] CHIP_ACC_MIN = {1'b1, {(CHIP_ACC_W - 1) {1'b0}}};
  localparam signed [SUM_W-1:0] SUM_MAX = {1'b0, {(SUM_W - 1) {1'b1}}};
  localparam signed [SUM_W-1:0] SUM_MIN = {1'b1, {(SUM_W - 1) {1'b0}}};
  localparam signed [CHIP_ACC_W-1:0] SQ_LIMIT = MON_SQ_IN_MAX[CHIP_ACC_W-1:0];
  localparam integer LANE_FIRST_INT = GROUPS * LANE;
  localparam [4:0] LANE_FIRST = LANE_FIRST_INT[4:0];
  localparam [2:0] PROMPT_STEP = PROMPT_GROUP[2:0];

  // Delay state
  reg [MON_PHASE_W-1:0] lane_prev[0:GROUPS-1];
  reg [CHIP_ACC_W-1:0] lane_acc_i[0:GROUPS-1];
  reg [CHIP_ACC_W-1:0] lane_acc_q[0:GROUPS-1];
  reg [SUM_W-1:0] lane_sum_r[0:GROUPS-1];
  reg [SUM_W-1:0] lane_sum_i[0:GROUPS-1];
  reg [GROUPS-1:0] lane_armed;
  reg [GROUPS-1:0] lane_sat;

  // Visit: delay phase and state read. The lane's offset is loaded with its
  // first delay's offset in the cycle before step 0, so no select sits in
  // front of the adds.
  reg [31:0] lane_offset;
  wire lane_visit = bank_valid && (bank_step != 3'd7);
  wire [GROUPS-1:0] lane_group_mask = {{(GROUPS - 1) {1'b0}}, 1'b1} << bank_step;

  reg lane_valid_v1;
  reg [2:0] lane_group_v1;
  reg [MON_PHASE_W-1:0] lane_pk_v1;
  reg [MON_PHASE_W-1:0] lane_prev_v1;
  reg [CHIP_ACC_W-1:0] lane_acc_i_v1;
  reg [CHIP_ACC_W-1:0] lane_acc_q_v1;
  reg [SUM_W-1:0] lane_sum_r_v1;
  reg [SUM_W-1:0] lane_sum_i_v1;
  reg lane_armed_v1;
  reg lane_sat_v1;
  reg [10:0] lane_wi_v1;
  reg [10:0] lane_wq_v1;

  always @(posedge clk) begin
    lane_offset <= bank_reload ? bank_offset_base : lane_offset - bank_spacing;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v1 <= 1'b0;
    end else begin
      lane_valid_v1 <= lane_visit;
    end
  end

  // State read, by constant indices so that no read passes the last delay
  reg     [MON_PHASE_W-1:0] lane_prev_rd;
  reg     [ CHIP_ACC_W-1:0] lane_acc_i_rd;
  reg     [ CHIP_ACC_W-1:0] lane_acc_q_rd;
  reg     [      SUM_W-1:0] lane_sum_r_rd;
  reg     [      SUM_W-1:0] lane_sum_i_rd;
  integer                   group;

  always @(*) begin
    lane_prev_rd  = lane_prev[0];
    lane_acc_i_rd = lane_acc_i[0];
    lane_acc_q_rd = lane_acc_q[0];
    lane_sum_r_rd = lane_sum_r[0];
    lane_sum_i_rd = lane_sum_i[0];
    for (group = 1; group < GROUPS; group = group + 1) begin
      if (bank_step == group[2:0]) begin
        lane_prev_rd  = lane_prev[group];
        lane_acc_i_rd = lane_acc_i[group];
        lane_acc_q_rd = lane_acc_q[group];
        lane_sum_r_rd = lane_sum_r[group];
        lane_sum_i_rd = lane_sum_i[group];
      end
    end
  end

  always @(posedge clk) begin
    lane_group_v1 <= bank_step;
    lane_pk_v1    <= bank_pp + lane_offset;
    lane_prev_v1  <= lane_prev_rd;
    lane_acc_i_v1 <= lane_acc_i_rd;
    lane_acc_q_v1 <= lane_acc_q_rd;
    lane_sum_r_v1 <= lane_sum_r_rd;
    lane_sum_i_v1 <= lane_sum_i_rd;
    lane_armed_v1 <= |(lane_armed & lane_group_mask);
    lane_sat_v1   <= |(lane_sat & lane_group_mask);
    lane_wi_v1    <= bank_wi;
    lane_wq_v1    <= bank_wq;
  end

  // Chip end, subcarrier sign, dump of the finished integration
  wire                  lane_end_v1 = !bank_start && (lane_pk_v1 < lane_prev_v1);
  wire [           5:0] lane_half = (bank_sc_half == 6'd0) ? 6'd1 : bank_sc_half;
  wire [          17:0] lane_sc_u = lane_pk_v1[31:20] * lane_half + (bank_cos ? 18'd2048 : 18'd0);
  wire                  lane_clear_v1 = bank_start || bank_dump;
  wire                  lane_armed_base = !bank_start && lane_armed_v1;

  reg                   lane_valid_v2;
  reg  [           2:0] lane_group_v2;
  reg                   lane_end_v2;
  reg                   lane_negate_v2;
  reg                   lane_square_v2;
  reg                   lane_clear_v2;
  reg  [CHIP_ACC_W-1:0] lane_acc_i_v2;
  reg  [CHIP_ACC_W-1:0] lane_acc_q_v2;
  reg  [     SUM_W-1:0] lane_sum_r_v2;
  reg  [     SUM_W-1:0] lane_sum_i_v2;
  reg                   lane_sat_v2;
  reg  [          10:0] lane_wi_v2;
  reg  [          10:0] lane_wq_v2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v2   <= 1'b0;
      lane_dump_valid <= 1'b0;
    end else begin
      lane_valid_v2   <= lane_valid_v1;
      lane_dump_valid <= lane_valid_v1 && bank_dump;
    end
  end

  always @(posedge clk) begin
    lane_group_v2   <= lane_group_v1;
    lane_end_v2     <= lane_end_v1;
    lane_negate_v2  <= lane_sc_u[MON_SC_INDEX_W];
    lane_square_v2  <= lane_end_v1 && lane_armed_base;
    lane_clear_v2   <= lane_clear_v1;
    lane_acc_i_v2   <= bank_start ? {CHIP_ACC_W{1'b0}} : lane_acc_i_v1;
    lane_acc_q_v2   <= bank_start ? {CHIP_ACC_W{1'b0}} : lane_acc_q_v1;
    lane_sum_r_v2   <= lane_clear_v1 ? {SUM_W{1'b0}} : lane_sum_r_v1;
    lane_sum_i_v2   <= lane_clear_v1 ? {SUM_W{1'b0}} : lane_sum_i_v1;
    lane_sat_v2     <= !lane_clear_v1 && lane_sat_v1;
    lane_wi_v2      <= lane_wi_v1;
    lane_wq_v2      <= lane_wq_v1;
    lane_dump_delay <= LANE_FIRST + {2'b00, lane_group_v1};
    lane_dump_sr    <= lane_sum_r_v1;
    lane_dump_si    <= lane_sum_i_v1;
    lane_dump_sat   <= lane_sat_v1;
    if (lane_valid_v1) begin
      lane_prev[lane_group_v1] <= lane_pk_v1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_armed <= {GROUPS{1'b0}};
    end else if (lane_valid_v1) begin
      lane_armed[lane_group_v1] <= lane_armed_base || lane_end_v1;
    end
  end

  // Contribution of the sample and the square inputs of the finished chip
  wire signed [CHIP_ACC_W-1:0] lane_shift_i = $signed(lane_acc_i_v2) >>> bank_chip_shift;
  wire signed [CHIP_ACC_W-1:0] lane_shift_q = $signed(lane_acc_q_v2) >>> bank_chip_shift;
  wire lane_clamp_i = (lane_shift_i > SQ_LIMIT) || (lane_shift_i < -SQ_LIMIT);
  wire lane_clamp_q = (lane_shift_q > SQ_LIMIT) || (lane_shift_q < -SQ_LIMIT);
  wire signed [15:0] lane_a = (lane_shift_i > SQ_LIMIT) ? 16'sd32767 :
      (lane_shift_i < -SQ_LIMIT) ? -16'sd32767 : lane_shift_i[15:0];
  wire signed [15:0] lane_b = (lane_shift_q > SQ_LIMIT) ? 16'sd32767 :
      (lane_shift_q < -SQ_LIMIT) ? -16'sd32767 : lane_shift_q[15:0];
  wire signed [11:0] lane_wi = $signed({lane_wi_v2[10], lane_wi_v2});
  wire signed [11:0] lane_wq = $signed({lane_wq_v2[10], lane_wq_v2});

  reg lane_valid_v3;
  reg [2:0] lane_group_v3;
  reg lane_end_v3;
  reg lane_square_v3;
  reg lane_clear_v3;
  reg signed [11:0] lane_ci_v3;
  reg signed [11:0] lane_cq_v3;
  reg signed [15:0] lane_a_v3;
  reg signed [15:0] lane_b_v3;
  reg [CHIP_ACC_W-1:0] lane_acc_i_v3;
  reg [CHIP_ACC_W-1:0] lane_acc_q_v3;
  reg [SUM_W-1:0] lane_sum_r_v3;
  reg [SUM_W-1:0] lane_sum_i_v3;
  reg lane_sat_v3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v3 <= 1'b0;
    end else begin
      lane_valid_v3 <= lane_valid_v2;
    end
  end

  always @(posedge clk) begin
    lane_group_v3  <= lane_group_v2;
    lane_end_v3    <= lane_end_v2;
    lane_square_v3 <= lane_square_v2;
    lane_clear_v3  <= lane_clear_v2;
    lane_ci_v3     <= lane_negate_v2 ? -lane_wi : lane_wi;
    lane_cq_v3     <= lane_negate_v2 ? -lane_wq : lane_wq;
    lane_a_v3      <= lane_a;
    lane_b_v3      <= lane_b;
    lane_acc_i_v3  <= lane_acc_i_v2;
    lane_acc_q_v3  <= lane_acc_q_v2;
    lane_sum_r_v3  <= lane_sum_r_v2;
    lane_sum_i_v3  <= lane_sum_i_v2;
    lane_sat_v3    <= lane_sat_v2 || (lane_square_v2 && (lane_clamp_i || lane_clamp_q));
  end

  // Chip sums, saturating
  wire signed [CHIP_ACC_W:0] lane_next_i = $signed(
      {lane_acc_i_v3[CHIP_ACC_W-1], lane_acc_i_v3}
  ) + {{(CHIP_ACC_W - 11) {lane_ci_v3[11]}}, lane_ci_v3};
  wire signed [CHIP_ACC_W:0] lane_next_q = $signed(
      {lane_acc_q_v3[CHIP_ACC_W-1], lane_acc_q_v3}
  ) + {{(CHIP_ACC_W - 11) {lane_cq_v3[11]}}, lane_cq_v3};
  wire lane_over_i = (lane_next_i[CHIP_ACC_W] != lane_next_i[CHIP_ACC_W-1]);
  wire lane_over_q = (lane_next_q[CHIP_ACC_W] != lane_next_q[CHIP_ACC_W-1]);
  wire [CHIP_ACC_W-1:0] lane_sat_i = !lane_over_i ? lane_next_i[CHIP_ACC_W-1:0] :
      (lane_next_i[CHIP_ACC_W] ? CHIP_ACC_MIN : CHIP_ACC_MAX);
  wire [CHIP_ACC_W-1:0] lane_sat_q = !lane_over_q ? lane_next_q[CHIP_ACC_W-1:0] :
      (lane_next_q[CHIP_ACC_W] ? CHIP_ACC_MIN : CHIP_ACC_MAX);

  always @(posedge clk) begin
    if (lane_valid_v3) begin
      lane_acc_i[lane_group_v3] <= lane_end_v3 ? {{(CHIP_ACC_W - 12) {lane_ci_v3[11]}}, lane_ci_v3} : lane_sat_i;
      lane_acc_q[lane_group_v3] <= lane_end_v3 ? {{(CHIP_ACC_W - 12) {lane_cq_v3[11]}}, lane_cq_v3} : lane_sat_q;
    end
  end

  // Complex square of the finished chip
  reg                    lane_valid_v4;
  reg        [      2:0] lane_group_v4;
  reg                    lane_square_v4;
  reg                    lane_clear_v4;
  reg signed [     16:0] lane_sum_ab_v4;
  reg signed [     16:0] lane_diff_ab_v4;
  reg signed [     15:0] lane_a_v4;
  reg signed [     15:0] lane_b_v4;
  reg        [SUM_W-1:0] lane_sum_r_v4;
  reg        [SUM_W-1:0] lane_sum_i_v4;
  reg                    lane_sat_v4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v4 <= 1'b0;
    end else begin
      lane_valid_v4 <= lane_valid_v3;
    end
  end

  always @(posedge clk) begin
    lane_group_v4   <= lane_group_v3;
    lane_square_v4  <= lane_square_v3;
    lane_clear_v4   <= lane_clear_v3;
    lane_sum_ab_v4  <= lane_a_v3 + lane_b_v3;
    lane_diff_ab_v4 <= lane_a_v3 - lane_b_v3;
    lane_a_v4       <= lane_a_v3;
    lane_b_v4       <= lane_b_v3;
    lane_sum_r_v4   <= lane_sum_r_v3;
    lane_sum_i_v4   <= lane_sum_i_v3;
    lane_sat_v4     <= lane_sat_v3 || (!lane_end_v3 && (lane_over_i || lane_over_q));
  end

  // Products in four parts, one for each nibble of the second factor with its
  // top part signed, in stage 4 and their sums in stage 5, because a whole
  // product in one cycle misses the clock
  reg                    lane_valid_v5;
  reg        [      2:0] lane_group_v5;
  reg                    lane_square_v5;
  reg                    lane_clear_v5;
  reg signed [     21:0] lane_re_part_v5[0:3];
  reg signed [     20:0] lane_ab_part_v5[0:3];
  reg        [SUM_W-1:0] lane_sum_r_v5;
  reg        [SUM_W-1:0] lane_sum_i_v5;
  reg                    lane_sat_v5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v5 <= 1'b0;
    end else begin
      lane_valid_v5 <= lane_valid_v4;
    end
  end

  always @(posedge clk) begin
    lane_group_v5  <= lane_group_v4;
    lane_square_v5 <= lane_square_v4;
    lane_clear_v5  <= lane_clear_v4;
    lane_re_part_v5[0] <= lane_sum_ab_v4 * $signed({1'b0, lane_diff_ab_v4[3:0]});
    lane_re_part_v5[1] <= lane_sum_ab_v4 * $signed({1'b0, lane_diff_ab_v4[7:4]});
    lane_re_part_v5[2] <= lane_sum_ab_v4 * $signed({1'b0, lane_diff_ab_v4[11:8]});
    lane_re_part_v5[3] <= lane_sum_ab_v4 * $signed(lane_diff_ab_v4[16:12]);
    lane_ab_part_v5[0] <= lane_a_v4 * $signed({1'b0, lane_b_v4[3:0]});
    lane_ab_part_v5[1] <= lane_a_v4 * $signed({1'b0, lane_b_v4[7:4]});
    lane_ab_part_v5[2] <= lane_a_v4 * $signed({1'b0, lane_b_v4[11:8]});
    lane_ab_part_v5[3] <= lane_a_v4 * $signed(lane_b_v4[15:12]);
    lane_sum_r_v5  <= lane_sum_r_v4;
    lane_sum_i_v5  <= lane_sum_i_v4;
    lane_sat_v5    <= lane_sat_v4;
  end

  // Both products fit 32 bits, since |a*a - b*b| and |a*b| stay below 2^30
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [33:0] lane_re_full = {{12{lane_re_part_v5[0][21]}}, lane_re_part_v5[0]} +
      {{8{lane_re_part_v5[1][21]}}, lane_re_part_v5[1], 4'd0} +
      {{4{lane_re_part_v5[2][21]}}, lane_re_part_v5[2], 8'd0} + {lane_re_part_v5[3], 12'd0};
  wire signed [32:0] lane_ab_full = {{12{lane_ab_part_v5[0][20]}}, lane_ab_part_v5[0]} +
      {{8{lane_ab_part_v5[1][20]}}, lane_ab_part_v5[1], 4'd0} +
      {{4{lane_ab_part_v5[2][20]}}, lane_ab_part_v5[2], 8'd0} + {lane_ab_part_v5[3], 12'd0};
  /* verilator lint_on UNUSEDSIGNAL */

  reg lane_valid_v6;
  reg [2:0] lane_group_v6;
  reg lane_square_v6;
  // Read only in the lane that holds delay 10
  /* verilator lint_off UNUSEDSIGNAL */
  reg lane_clear_v6;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [31:0] lane_re_v6;
  reg signed [31:0] lane_ab_v6;
  reg [SUM_W-1:0] lane_sum_r_v6;
  reg [SUM_W-1:0] lane_sum_i_v6;
  reg lane_sat_v6;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v6 <= 1'b0;
    end else begin
      lane_valid_v6 <= lane_valid_v5;
    end
  end

  always @(posedge clk) begin
    lane_group_v6  <= lane_group_v5;
    lane_square_v6 <= lane_square_v5;
    lane_clear_v6  <= lane_clear_v5;
    lane_re_v6     <= lane_re_full[31:0];
    lane_ab_v6     <= lane_ab_full[31:0];
    lane_sum_r_v6  <= lane_sum_r_v5;
    lane_sum_i_v6  <= lane_sum_i_v5;
    lane_sat_v6    <= lane_sat_v5;
  end

  // Integration sums, added in 24-bit halves and saturated
  wire [SUM_W-1:0] lane_add_r = lane_square_v6 ? {{(SUM_W - 32) {lane_re_v6[31]}}, lane_re_v6} : {SUM_W{1'b0}};
  wire [SUM_W-1:0] lane_add_i = lane_square_v6 ?
      {{(SUM_W - 32) {lane_ab_v6[31]}}, lane_ab_v6[30:0], 1'b0} : {SUM_W{1'b0}};

  reg lane_valid_v7;
  reg [2:0] lane_group_v7;
  reg [HALF_W:0] lane_lo_r_v7;
  reg [HALF_W:0] lane_lo_i_v7;
  reg [SUM_W-1:0] lane_base_r_v7;
  reg [SUM_W-1:0] lane_base_i_v7;
  reg [SUM_W-1:0] lane_add_r_v7;
  reg [SUM_W-1:0] lane_add_i_v7;
  reg lane_sat_v7;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_v7 <= 1'b0;
    end else begin
      lane_valid_v7 <= lane_valid_v6;
    end
  end

  always @(posedge clk) begin
    lane_group_v7  <= lane_group_v6;
    lane_lo_r_v7   <= {1'b0, lane_sum_r_v6[HALF_W-1:0]} + {1'b0, lane_add_r[HALF_W-1:0]};
    lane_lo_i_v7   <= {1'b0, lane_sum_i_v6[HALF_W-1:0]} + {1'b0, lane_add_i[HALF_W-1:0]};
    lane_base_r_v7 <= lane_sum_r_v6;
    lane_base_i_v7 <= lane_sum_i_v6;
    lane_add_r_v7  <= lane_add_r;
    lane_add_i_v7  <= lane_add_i;
    lane_sat_v7    <= lane_sat_v6;
  end

  wire [HALF_W-1:0] lane_hi_r = lane_base_r_v7[SUM_W-1:HALF_W] + lane_add_r_v7[SUM_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, lane_lo_r_v7[HALF_W]};
  wire [HALF_W-1:0] lane_hi_i = lane_base_i_v7[SUM_W-1:HALF_W] + lane_add_i_v7[SUM_W-1:HALF_W] +
      {{(HALF_W - 1) {1'b0}}, lane_lo_i_v7[HALF_W]};
  wire lane_ovf_r = (lane_base_r_v7[SUM_W-1] == lane_add_r_v7[SUM_W-1]) &&
      (lane_hi_r[HALF_W-1] != lane_base_r_v7[SUM_W-1]);
  wire lane_ovf_i = (lane_base_i_v7[SUM_W-1] == lane_add_i_v7[SUM_W-1]) &&
      (lane_hi_i[HALF_W-1] != lane_base_i_v7[SUM_W-1]);

  // The last write of a delay lands in the cycle before its next read
  always @(posedge clk) begin
    if (lane_valid_v7) begin
      lane_sum_r[lane_group_v7] <= lane_ovf_r ? (lane_base_r_v7[SUM_W-1] ? SUM_MIN : SUM_MAX) :
          {lane_hi_r, lane_lo_r_v7[HALF_W-1:0]};
      lane_sum_i[lane_group_v7] <= lane_ovf_i ? (lane_base_i_v7[SUM_W-1] ? SUM_MIN : SUM_MAX) :
          {lane_hi_i, lane_lo_i_v7[HALF_W-1:0]};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_sat <= {GROUPS{1'b0}};
    end else if (lane_valid_v7) begin
      lane_sat[lane_group_v7] <= lane_sat_v7 || lane_ovf_r || lane_ovf_i;
    end
  end

  // Squares added to the prompt delay
  generate
    if ((PROMPT_GROUP >= 0) && (PROMPT_GROUP < GROUPS)) begin : g_prompt
      reg [MON_CHIP_COUNT_W-1:0] lane_chips;
      wire [MON_CHIP_COUNT_W-1:0] lane_chips_base = lane_clear_v6 ? {MON_CHIP_COUNT_W{1'b0}} : lane_chips;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_chips <= {MON_CHIP_COUNT_W{1'b0}};
        end else if (lane_valid_v6 && (lane_group_v6 == PROMPT_STEP)) begin
          lane_chips <= lane_chips_base + {{(MON_CHIP_COUNT_W - 1) {1'b0}},
              lane_square_v6 && (lane_chips_base != {MON_CHIP_COUNT_W{1'b1}})};
        end
      end

      assign lane_prompt_chips = lane_chips;
    end else begin : g_no_prompt
      assign lane_prompt_chips = {MON_CHIP_COUNT_W{1'b0}};
    end
  endgenerate

endmodule
