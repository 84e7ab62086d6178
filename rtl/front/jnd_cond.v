// Conditioning of one front-end input. The strobe capture keeps the last
// sample of each sample period and hands it over on the tick, and in the next
// period a few phase-scheduled steps do the DC removal, the AGC statistics and
// the frequency translation. A delay line then presents the result exactly
// OUT_DELAY samples after the sample count at the strobe, whatever the strobe
// phase or the settings.
module jnd_cond #(
    parameter integer OUT_DELAY = 4
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tb_tick,
    input  wire [ 2:0] tb_phase,
    input  wire        fe_strobe,
    input  wire [ 3:0] fe_i,
    input  wire [ 3:0] fe_q,
    input  wire [31:0] host_cond_ctrl,
    input  wire        host_cond_ctrl_wr,
    input  wire [31:0] host_nco_rate,
    input  wire [ 4:0] host_hist_addr,
    output wire [ 5:0] cond_i,
    output wire [ 5:0] cond_q,
    output wire        cond_blank,
    output wire [ 2:0] cond_strobe_phase,
    output wire        cond_strobe_seen,
    output wire [15:0] cond_miss_count,
    output wire [15:0] cond_double_count,
    output wire [23:0] cond_dc_i,
    output wire [23:0] cond_dc_q,
    output wire [31:0] cond_agc_sum_i,
    output wire [31:0] cond_agc_sum_q,
    output wire [31:0] cond_agc_seq,
    output wire [31:0] cond_hist_data,
    output wire        cond_ev_phase,
    output wire        cond_ev_miss,
    output wire        cond_ev_double
);

  `include "jnd_defs.vh"

  // Internal widths: a window holds at most 2^24 samples of magnitude 8 or less
  localparam integer WINDOW_MAX = 24;
  localparam [4:0] WINDOW_DEFAULT = 5'd24;
  localparam integer BIN_W = WINDOW_MAX + 1;
  localparam integer SUM_W = WINDOW_MAX + 4;
  localparam integer Y_W = DC_ACC_W + 1;
  localparam integer PRODUCT_W = CS_W + LO_AMP_W;
  localparam integer ROUND_SHIFT = 5;
  localparam integer CHAIN = OUT_DELAY - 1;

  // COND_CTRL fields
  localparam integer CTRL_DC_EN = 0;
  localparam integer CTRL_MIX_EN = 1;
  localparam integer CTRL_SHIFT_LSB = 4;
  localparam integer CTRL_WINDOW_LSB = 8;

  // Processing steps, by sample phase, for the sample handed over on the tick
  localparam [2:0] PH_AGC = 3'd1;
  localparam [2:0] PH_BIN = 3'd2;
  localparam [2:0] PH_WINDOW = 3'd3;
  localparam [2:0] PH_DC_SUB = 3'd2;
  localparam [2:0] PH_DC_ACC = 3'd3;
  localparam [2:0] PH_PRODUCT = 3'd4;
  localparam [2:0] PH_MIX = 3'd5;
  localparam [2:0] PH_SHIFT = 3'd7;
  localparam [2:0] PH_SETTINGS = 3'd7;

  localparam signed [Y_W-1:0] Y_LIMIT_HIGH = (1 <<< (CS_W - 1)) - 1;
  localparam signed [Y_W-1:0] Y_LIMIT_LOW = -(1 <<< (CS_W - 1));
  localparam signed [PRODUCT_W-1:0] ROUND_HALF = 1 <<< (ROUND_SHIFT - 1);
  localparam [4:0] WINDOW_LOW = 5'd8;
  localparam [4:0] WINDOW_HIGH = 5'd24;

  generate
    if (OUT_DELAY < 2) begin : g_bad_delay
      $error("jnd_cond: OUT_DELAY %0d is below the two samples of processing", OUT_DELAY);
    end
  endgenerate

  // Local-oscillator table, round(15*cos) and round(15*sin) at (k + 0.5)/32 cycles
  function [2*LO_AMP_W-1:0] lo_entry;
    input [LO_INDEX_W-1:0] index;
    begin
      case (index)
        5'd0: lo_entry = {5'sd15, 5'sd1};
        5'd1: lo_entry = {5'sd14, 5'sd4};
        5'd2: lo_entry = {5'sd13, 5'sd7};
        5'd3: lo_entry = {5'sd12, 5'sd10};
        5'd4: lo_entry = {5'sd10, 5'sd12};
        5'd5: lo_entry = {5'sd7, 5'sd13};
        5'd6: lo_entry = {5'sd4, 5'sd14};
        5'd7: lo_entry = {5'sd1, 5'sd15};
        5'd8: lo_entry = {-5'sd1, 5'sd15};
        5'd9: lo_entry = {-5'sd4, 5'sd14};
        5'd10: lo_entry = {-5'sd7, 5'sd13};
        5'd11: lo_entry = {-5'sd10, 5'sd12};
        5'd12: lo_entry = {-5'sd12, 5'sd10};
        5'd13: lo_entry = {-5'sd13, 5'sd7};
        5'd14: lo_entry = {-5'sd14, 5'sd4};
        5'd15: lo_entry = {-5'sd15, 5'sd1};
        5'd16: lo_entry = {-5'sd15, -5'sd1};
        5'd17: lo_entry = {-5'sd14, -5'sd4};
        5'd18: lo_entry = {-5'sd13, -5'sd7};
        5'd19: lo_entry = {-5'sd12, -5'sd10};
        5'd20: lo_entry = {-5'sd10, -5'sd12};
        5'd21: lo_entry = {-5'sd7, -5'sd13};
        5'd22: lo_entry = {-5'sd4, -5'sd14};
        5'd23: lo_entry = {-5'sd1, -5'sd15};
        5'd24: lo_entry = {5'sd1, -5'sd15};
        5'd25: lo_entry = {5'sd4, -5'sd14};
        5'd26: lo_entry = {5'sd7, -5'sd13};
        5'd27: lo_entry = {5'sd10, -5'sd12};
        5'd28: lo_entry = {5'sd12, -5'sd10};
        5'd29: lo_entry = {5'sd13, -5'sd7};
        5'd30: lo_entry = {5'sd14, -5'sd4};
        default: lo_entry = {5'sd15, -5'sd1};
      endcase
    end
  endfunction

  function [CS_W-1:0] saturate_y;
    input signed [Y_W-1:0] value;
    begin
      if (value > Y_LIMIT_HIGH) begin
        saturate_y = Y_LIMIT_HIGH[CS_W-1:0];
      end else if (value < Y_LIMIT_LOW) begin
        saturate_y = Y_LIMIT_LOW[CS_W-1:0];
      end else begin
        saturate_y = value[CS_W-1:0];
      end
    end
  endfunction

  // Phase steps as a one-hot ring, aligned on every tick, so that no step
  // decodes the phase input
  reg [7:0] step_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= 8'd1;
    end else if (tb_tick) begin
      step_q <= 8'd2;
    end else begin
      step_q <= {step_q[6:0], step_q[7]};
    end
  end

  // Strobe capture
  reg  [FE_W-1:0] cap_i_q;
  reg  [FE_W-1:0] cap_q_q;
  reg             period_strobe_q;
  reg             strobe_seen_q;
  reg  [     2:0] strobe_phase_q;
  reg  [    15:0] miss_count_q;
  reg  [    15:0] double_count_q;
  reg             ev_phase_q;
  reg             ev_miss_q;
  reg             ev_double_q;
  wire            strobe_double;
  wire            strobe_miss;

  assign strobe_double = fe_strobe && period_strobe_q && !tb_tick;
  assign strobe_miss   = tb_tick && !period_strobe_q && strobe_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cap_i_q         <= {FE_W{1'b0}};
      cap_q_q         <= {FE_W{1'b0}};
      period_strobe_q <= 1'b0;
      strobe_seen_q   <= 1'b0;
      strobe_phase_q  <= 3'd0;
      miss_count_q    <= 16'd0;
      double_count_q  <= 16'd0;
      ev_phase_q      <= 1'b0;
      ev_miss_q       <= 1'b0;
      ev_double_q     <= 1'b0;
    end else begin
      if (fe_strobe) begin
        cap_i_q <= fe_i;
        cap_q_q <= fe_q;
      end
      period_strobe_q <= tb_tick ? fe_strobe : (period_strobe_q || fe_strobe);

      // Phase register, set without an event by the first strobe
      ev_phase_q <= 1'b0;
      if (fe_strobe) begin
        strobe_seen_q  <= 1'b1;
        strobe_phase_q <= tb_phase;
        ev_phase_q     <= strobe_seen_q && (tb_phase != strobe_phase_q);
      end

      ev_miss_q   <= strobe_miss;
      ev_double_q <= strobe_double;
      if (strobe_miss && miss_count_q != 16'hFFFF) begin
        miss_count_q <= miss_count_q + 16'd1;
      end
      if (strobe_double && double_count_q != 16'hFFFF) begin
        double_count_q <= double_count_q + 16'd1;
      end
    end
  end

  assign cond_strobe_phase = strobe_phase_q;
  assign cond_strobe_seen  = strobe_seen_q;
  assign cond_miss_count   = miss_count_q;
  assign cond_double_count = double_count_q;
  assign cond_ev_phase     = ev_phase_q;
  assign cond_ev_miss      = ev_miss_q;
  assign cond_ev_double    = ev_double_q;

  // Hand-over on the tick
  reg [FE_W-1:0] raw_i_q;
  reg [FE_W-1:0] raw_q_q;
  reg            raw_valid_q;
  reg            live_q;
  reg            ticked_q;

  // The hand-over at the first tick after reset carries no real period.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      raw_i_q     <= {FE_W{1'b0}};
      raw_q_q     <= {FE_W{1'b0}};
      raw_valid_q <= 1'b0;
      live_q      <= 1'b0;
      ticked_q    <= 1'b0;
    end else if (tb_tick) begin
      raw_i_q     <= cap_i_q;
      raw_q_q     <= cap_q_q;
      raw_valid_q <= period_strobe_q;
      live_q      <= ticked_q;
      ticked_q    <= 1'b1;
    end
  end

  // Settings pipeline
  reg  [31:0] ctrl_stage_q      [0:1];
  reg  [31:0] rate_stage_q      [0:1];
  reg         restart_stage_q   [0:1];
  reg         restart_pending_q;
  reg         restart_q;
  reg         restart_sum_q;
  reg         dc_en_q;
  reg         mix_en_q;
  reg  [ 3:0] dc_shift_q;
  reg  [ 4:0] window_q;
  reg  [31:0] nco_rate_q;
  wire [ 4:0] window_field;

  assign window_field = ctrl_stage_q[1][CTRL_WINDOW_LSB+:5];

  // A value first shown during sample s applies from the sample period s + 2
  // on, and a COND_CTRL write restarts the window with that same period. The
  // settings move at the last phase of each sample, so the period handed over
  // at the next tick sees them.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_stage_q[0]    <= 32'd0;
      ctrl_stage_q[1]    <= 32'd0;
      rate_stage_q[0]    <= 32'd0;
      rate_stage_q[1]    <= 32'd0;
      restart_stage_q[0] <= 1'b0;
      restart_stage_q[1] <= 1'b0;
      restart_pending_q  <= 1'b0;
      restart_q          <= 1'b0;
      restart_sum_q      <= 1'b0;
      dc_en_q            <= 1'b0;
      mix_en_q           <= 1'b0;
      dc_shift_q         <= 4'd0;
      window_q           <= WINDOW_DEFAULT;
      nco_rate_q         <= 32'd0;
    end else if (step_q[PH_SETTINGS]) begin
      ctrl_stage_q[0] <= host_cond_ctrl;
      ctrl_stage_q[1] <= ctrl_stage_q[0];
      rate_stage_q[0] <= host_nco_rate;
      rate_stage_q[1] <= rate_stage_q[0];
      restart_stage_q[0] <= restart_pending_q || host_cond_ctrl_wr;
      restart_stage_q[1] <= restart_stage_q[0];
      restart_pending_q <= 1'b0;
      restart_q <= restart_stage_q[1];
      restart_sum_q <= restart_stage_q[1];
      dc_en_q <= ctrl_stage_q[1][CTRL_DC_EN];
      mix_en_q <= ctrl_stage_q[1][CTRL_MIX_EN];
      dc_shift_q <= ctrl_stage_q[1][CTRL_SHIFT_LSB+:4];
      window_q           <= (window_field < WINDOW_LOW || window_field > WINDOW_HIGH) ?
          WINDOW_DEFAULT : window_field;
      nco_rate_q <= rate_stage_q[1];
    end else if (host_cond_ctrl_wr) begin
      restart_pending_q <= 1'b1;
    end
  end

  // AGC statistics and histogram
  reg     [     SUM_W-1:0] agc_sum_i_q;
  reg     [     SUM_W-1:0] agc_sum_q_q;
  reg     [     SUM_W-1:0] agc_last_i_q;
  reg     [     SUM_W-1:0] agc_last_q_q;
  reg     [          31:0] agc_seq_q;
  reg     [          31:0] agc_seq_next_q;
  reg     [     BIN_W-1:0] hist_i_q        [0:HIST_BINS-1];
  reg     [     BIN_W-1:0] hist_q_q        [0:HIST_BINS-1];
  reg     [     BIN_W-1:0] hist_last_i_q   [0:HIST_BINS-1];
  reg     [     BIN_W-1:0] hist_last_q_q   [0:HIST_BINS-1];
  reg     [WINDOW_MAX-1:0] window_count_q;
  reg                      window_end_q;
  reg     [          31:0] hist_data_q;
  wire    [           3:0] bin_i;
  wire    [           3:0] bin_q;
  wire    [           3:0] magnitude_i;
  wire    [           3:0] magnitude_q;
  reg     [     BIN_W-1:0] bin_i_count_q;
  reg     [     BIN_W-1:0] bin_q_count_q;
  wire    [     SUM_W-1:0] agc_next_i;
  wire    [     SUM_W-1:0] agc_next_q;
  wire    [WINDOW_MAX-1:0] window_mask;
  wire    [WINDOW_MAX-1:0] window_position;
  integer                  bin;

  assign bin_i           = {~raw_i_q[3], raw_i_q[2:0]};
  assign bin_q           = {~raw_q_q[3], raw_q_q[2:0]};
  assign magnitude_i     = raw_i_q[3] ? (4'd0 - raw_i_q) : raw_i_q;
  assign magnitude_q     = raw_q_q[3] ? (4'd0 - raw_q_q) : raw_q_q;
  assign agc_next_i      = agc_sum_i_q + {{(SUM_W - 4) {1'b0}}, magnitude_i};
  assign agc_next_q      = agc_sum_q_q + {{(SUM_W - 4) {1'b0}}, magnitude_q};
  assign window_mask     = ~({WINDOW_MAX{1'b1}} << window_q);
  assign window_position = restart_q ? {WINDOW_MAX{1'b0}} : window_count_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_sum_i_q    <= {SUM_W{1'b0}};
      agc_sum_q_q    <= {SUM_W{1'b0}};
      agc_last_i_q   <= {SUM_W{1'b0}};
      agc_last_q_q   <= {SUM_W{1'b0}};
      window_count_q <= {WINDOW_MAX{1'b0}};
      window_end_q   <= 1'b0;
      bin_i_count_q  <= {BIN_W{1'b0}};
      bin_q_count_q  <= {BIN_W{1'b0}};
      for (bin = 0; bin < HIST_BINS; bin = bin + 1) begin
        hist_i_q[bin]      <= {BIN_W{1'b0}};
        hist_q_q[bin]      <= {BIN_W{1'b0}};
        hist_last_i_q[bin] <= {BIN_W{1'b0}};
        hist_last_q_q[bin] <= {BIN_W{1'b0}};
      end
    end else if (step_q[PH_AGC] && live_q) begin
      // The restart selects after the sums, and from its own copy, because
      // clearing ahead of the adders put the restart fan-out on the carry chain.
      if (restart_sum_q) begin
        agc_sum_i_q <= {SUM_W{1'b0}};
        agc_sum_q_q <= {SUM_W{1'b0}};
      end
      if (raw_valid_q) begin
        agc_sum_i_q <= restart_sum_q ? {{(SUM_W - 4) {1'b0}}, magnitude_i} : agc_next_i;
        agc_sum_q_q <= restart_sum_q ? {{(SUM_W - 4) {1'b0}}, magnitude_q} : agc_next_q;
      end
      bin_i_count_q  <= restart_q ? {BIN_W{1'b0}} : hist_i_q[bin_i];
      bin_q_count_q  <= restart_q ? {BIN_W{1'b0}} : hist_q_q[bin_q];
      window_end_q   <= (window_position == window_mask);
      window_count_q <= window_position + {{(WINDOW_MAX - 1) {1'b0}}, 1'b1};
    end else if (step_q[PH_BIN] && live_q) begin
      if (restart_q) begin
        for (bin = 0; bin < HIST_BINS; bin = bin + 1) begin
          hist_i_q[bin] <= {BIN_W{1'b0}};
          hist_q_q[bin] <= {BIN_W{1'b0}};
        end
      end
      if (raw_valid_q) begin
        hist_i_q[bin_i] <= bin_i_count_q + {{(BIN_W - 1) {1'b0}}, 1'b1};
        hist_q_q[bin_q] <= bin_q_count_q + {{(BIN_W - 1) {1'b0}}, 1'b1};
      end
    end else if (step_q[PH_WINDOW] && window_end_q) begin
      agc_last_i_q   <= agc_sum_i_q;
      agc_last_q_q   <= agc_sum_q_q;
      agc_sum_i_q    <= {SUM_W{1'b0}};
      agc_sum_q_q    <= {SUM_W{1'b0}};
      window_count_q <= {WINDOW_MAX{1'b0}};
      window_end_q   <= 1'b0;
      for (bin = 0; bin < HIST_BINS; bin = bin + 1) begin
        hist_last_i_q[bin] <= hist_i_q[bin];
        hist_last_q_q[bin] <= hist_q_q[bin];
        hist_i_q[bin]      <= {BIN_W{1'b0}};
        hist_q_q[bin]      <= {BIN_W{1'b0}};
      end
    end
  end

  // The next count is formed every cycle, so the close only loads it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      agc_seq_q      <= 32'd0;
      agc_seq_next_q <= 32'd1;
    end else begin
      agc_seq_next_q <= agc_seq_q + 32'd1;
      if (step_q[PH_WINDOW] && window_end_q) begin
        agc_seq_q <= agc_seq_next_q;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_data_q <= 32'd0;
    end else if (host_hist_addr[4]) begin
      hist_data_q <= {{(32 - BIN_W) {1'b0}}, hist_last_q_q[host_hist_addr[3:0]]};
    end else begin
      hist_data_q <= {{(32 - BIN_W) {1'b0}}, hist_last_i_q[host_hist_addr[3:0]]};
    end
  end

  assign cond_agc_sum_i = {{(32 - SUM_W) {1'b0}}, agc_last_i_q};
  assign cond_agc_sum_q = {{(32 - SUM_W) {1'b0}}, agc_last_q_q};
  assign cond_agc_seq   = agc_seq_q;
  assign cond_hist_data = hist_data_q;

  // DC removal
  reg signed  [DC_ACC_W-1:0] dc_acc_i_q;
  reg signed  [DC_ACC_W-1:0] dc_acc_q_q;
  reg signed  [DC_ACC_W-1:0] dc_shifted_i_q;
  reg signed  [DC_ACC_W-1:0] dc_shifted_q_q;
  reg signed  [     Y_W-1:0] dc_y_i_q;
  reg signed  [     Y_W-1:0] dc_y_q_q;
  wire signed [     Y_W-1:0] twice_i;
  wire signed [     Y_W-1:0] twice_q;

  assign twice_i = {{(Y_W - FE_W - 1) {raw_i_q[3]}}, raw_i_q, 1'b0};
  assign twice_q = {{(Y_W - FE_W - 1) {raw_q_q[3]}}, raw_q_q, 1'b0};

  // The shifted accumulator is refreshed every cycle and doubles as DC_I and DC_Q.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dc_acc_i_q     <= {DC_ACC_W{1'b0}};
      dc_acc_q_q     <= {DC_ACC_W{1'b0}};
      dc_shifted_i_q <= {DC_ACC_W{1'b0}};
      dc_shifted_q_q <= {DC_ACC_W{1'b0}};
      dc_y_i_q       <= {Y_W{1'b0}};
      dc_y_q_q       <= {Y_W{1'b0}};
    end else begin
      dc_shifted_i_q <= dc_acc_i_q >>> dc_shift_q;
      dc_shifted_q_q <= dc_acc_q_q >>> dc_shift_q;

      if (step_q[PH_DC_SUB]) begin
        if (dc_en_q) begin
          dc_y_i_q <= twice_i - {dc_shifted_i_q[DC_ACC_W-1], dc_shifted_i_q};
          dc_y_q_q <= twice_q - {dc_shifted_q_q[DC_ACC_W-1], dc_shifted_q_q};
        end else begin
          dc_y_i_q <= twice_i;
          dc_y_q_q <= twice_q;
        end
      end

      if (step_q[PH_DC_ACC]) begin
        if (!dc_en_q) begin
          dc_acc_i_q <= {DC_ACC_W{1'b0}};
          dc_acc_q_q <= {DC_ACC_W{1'b0}};
        end else if (raw_valid_q) begin
          dc_acc_i_q <= dc_acc_i_q + dc_y_i_q[DC_ACC_W-1:0];
          dc_acc_q_q <= dc_acc_q_q + dc_y_q_q[DC_ACC_W-1:0];
        end
      end
    end
  end

  assign cond_dc_i = dc_shifted_i_q;
  assign cond_dc_q = dc_shifted_q_q;

  // Frequency translation
  localparam integer NCO_HALF_W = COND_NCO_W / 2;
  reg         [COND_NCO_W-1:0] nco_phase_q;
  reg         [COND_NCO_W-1:0] nco_sum_q;
  reg         [  NCO_HALF_W:0] nco_sum_low_q;
  reg signed  [      CS_W-1:0] mix_y_i_q;
  reg signed  [      CS_W-1:0] mix_y_q_q;
  reg signed  [  LO_AMP_W-1:0] lo_cos_q;
  reg signed  [  LO_AMP_W-1:0] lo_sin_q;
  reg signed  [ PRODUCT_W-1:0] product_ic_q;
  reg signed  [ PRODUCT_W-1:0] product_qs_q;
  reg signed  [ PRODUCT_W-1:0] product_qc_q;
  reg signed  [ PRODUCT_W-1:0] product_is_q;
  reg         [      CS_W-1:0] result_i_q;
  reg         [      CS_W-1:0] result_q_q;
  reg                          result_blank_q;
  wire        [2*LO_AMP_W-1:0] lo_pair;
  // The bits below the rounding shift are dropped by design
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [ PRODUCT_W-1:0] round_i;
  wire signed [ PRODUCT_W-1:0] round_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Sums cannot overflow, because the saturated y times 15 stays within 480.
  assign lo_pair = lo_entry(nco_phase_q[COND_NCO_W-1-:LO_INDEX_W]);
  assign round_i = product_ic_q + product_qs_q + ROUND_HALF;
  assign round_q = product_qc_q - product_is_q + ROUND_HALF;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      nco_phase_q    <= {COND_NCO_W{1'b0}};
      nco_sum_q      <= {COND_NCO_W{1'b0}};
      nco_sum_low_q  <= {(NCO_HALF_W + 1) {1'b0}};
      mix_y_i_q      <= {CS_W{1'b0}};
      mix_y_q_q      <= {CS_W{1'b0}};
      lo_cos_q       <= {LO_AMP_W{1'b0}};
      lo_sin_q       <= {LO_AMP_W{1'b0}};
      product_ic_q   <= {PRODUCT_W{1'b0}};
      product_qs_q   <= {PRODUCT_W{1'b0}};
      product_qc_q   <= {PRODUCT_W{1'b0}};
      product_is_q   <= {PRODUCT_W{1'b0}};
      result_i_q     <= {CS_W{1'b0}};
      result_q_q     <= {CS_W{1'b0}};
      result_blank_q <= 1'b1;
    end else begin
      if (step_q[PH_DC_ACC]) begin
        mix_y_i_q <= saturate_y(dc_y_i_q);
        mix_y_q_q <= saturate_y(dc_y_q_q);
        lo_cos_q  <= lo_pair[2*LO_AMP_W-1:LO_AMP_W];
        lo_sin_q  <= lo_pair[LO_AMP_W-1:0];
      end

      // The sum is formed ahead in two halves, low then high, while phase and
      // rate are steady. Both change at least four cycles before the phase
      // step, and a whole 32-bit add in one cycle missed the slow corner.
      nco_sum_low_q <= {1'b0, nco_phase_q[NCO_HALF_W-1:0]} + {1'b0, nco_rate_q[NCO_HALF_W-1:0]};
      nco_sum_q <= {
        nco_phase_q[COND_NCO_W-1:NCO_HALF_W] + nco_rate_q[COND_NCO_W-1:NCO_HALF_W]
            + {{(COND_NCO_W - NCO_HALF_W - 1) {1'b0}}, nco_sum_low_q[NCO_HALF_W]},
        nco_sum_low_q[NCO_HALF_W-1:0]
      };

      // The phase steps on every sample while mixing, blanked ones included.
      if (step_q[PH_PRODUCT]) begin
        product_ic_q <= mix_y_i_q * lo_cos_q;
        product_qs_q <= mix_y_q_q * lo_sin_q;
        product_qc_q <= mix_y_q_q * lo_cos_q;
        product_is_q <= mix_y_i_q * lo_sin_q;
        if (mix_en_q) begin
          nco_phase_q <= nco_sum_q;
        end
      end

      if (step_q[PH_MIX]) begin
        result_blank_q <= !raw_valid_q;
        if (!raw_valid_q) begin
          result_i_q <= {CS_W{1'b0}};
          result_q_q <= {CS_W{1'b0}};
        end else if (mix_en_q) begin
          result_i_q <= round_i[PRODUCT_W-1:ROUND_SHIFT];
          result_q_q <= round_q[PRODUCT_W-1:ROUND_SHIFT];
        end else begin
          result_i_q <= mix_y_i_q;
          result_q_q <= mix_y_q_q;
        end
      end
    end
  end

  // Delay line to the sample of the correlators
  reg     [CS_W-1:0] delay_i_q    [0:CHAIN-1];
  reg     [CS_W-1:0] delay_q_q    [0:CHAIN-1];
  reg                delay_blank_q[0:CHAIN-1];
  integer            stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage < CHAIN; stage = stage + 1) begin
        delay_i_q[stage]     <= {CS_W{1'b0}};
        delay_q_q[stage]     <= {CS_W{1'b0}};
        delay_blank_q[stage] <= 1'b1;
      end
    end else if (step_q[PH_SHIFT]) begin
      delay_i_q[0]     <= result_i_q;
      delay_q_q[0]     <= result_q_q;
      delay_blank_q[0] <= result_blank_q;
      for (stage = 1; stage < CHAIN; stage = stage + 1) begin
        delay_i_q[stage]     <= delay_i_q[stage-1];
        delay_q_q[stage]     <= delay_q_q[stage-1];
        delay_blank_q[stage] <= delay_blank_q[stage-1];
      end
    end
  end

  assign cond_i     = delay_i_q[CHAIN-1];
  assign cond_q     = delay_q_q[CHAIN-1];
  assign cond_blank = delay_blank_q[CHAIN-1];

endmodule
