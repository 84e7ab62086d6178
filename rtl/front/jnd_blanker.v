// Pulse blanker of one input. Each sample's power is compared with a
// multiple of a running noise-floor estimate, and every crossing blanks the
// samples from PRE before it to POST after it. The samples wait BLANK_DELAY
// periods in a delay line, so that the pre-guard can still reach them, and
// the floor estimate learns only from the samples that leave the line
// unblanked. All steps of a sample run at fixed phases of its period.
module jnd_blanker #(
    parameter integer INPUT = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        tb_tick,
    input  wire [ 5:0] cond_i,
    input  wire [ 5:0] cond_q,
    input  wire        cond_blank,
    input  wire        unit_req_valid,
    input  wire [ 1:0] unit_req_sel,
    input  wire        unit_req_write,
    // Byte lanes of the address are not decoded
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 7:0] unit_req_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [31:0] unit_req_wdata,
    output reg         blank_rsp_valid,
    output reg         blank_rsp_err,
    output reg  [31:0] blank_rsp_rdata,
    output wire [ 5:0] blank_out_i,
    output wire [ 5:0] blank_out_q,
    output wire        blank_out_flag,
    output reg         blank_ev_sat
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam integer LINE = BLANK_DELAY - 1;
  localparam integer LINE_ADDR_W = 7;
  localparam integer SAMPLE_W = 2 * CS_W;
  localparam integer LHS_W = BLANK_POWER_W + BLANK_THRESHOLD_FRAC + (1 << BLANK_SHIFT_W) - 1;
  localparam integer RHS_W = BLANK_THRESHOLD_W + BLANK_FLOOR_W;
  localparam integer SLICE_W = BLANK_FLOOR_W / 3;
  localparam integer PART_W = BLANK_THRESHOLD_W + SLICE_W;
  localparam integer RHS_HIGH_W = RHS_W - SLICE_W;
  localparam integer WINDOW_W = DUTY_WINDOW_MAX;
  localparam [1:0] SEL_BLANKER = 2'd1;
  localparam [2:0] SLICE = INPUT[2:0];
  localparam [4:0] WINDOW_LOW = DUTY_WINDOW_MIN[4:0];
  localparam [4:0] WINDOW_HIGH = DUTY_WINDOW_MAX[4:0];
  localparam [4:0] THRESHOLD_SHIFT = BLANK_THRESHOLD_FRAC[4:0];
  localparam [4:0] TRAIN_SHIFT = BLANK_TRAIN_SHIFT[4:0];

  // Steps, by phase of the sample period
  localparam integer PH_MARK = 5;
  localparam integer PH_UPDATE = 6;
  localparam integer PH_SHIFT = 7;

  // Register words, by address bits [4:2]
  localparam [2:0] W_CTRL = BLANK_CTRL[4:2];
  localparam [2:0] W_THRESHOLD = BLANK_THRESHOLD[4:2];
  localparam [2:0] W_GUARD = BLANK_GUARD[4:2];
  localparam [2:0] W_FLOOR = BLANK_FLOOR[4:2];
  localparam [2:0] W_COUNT = BLANK_COUNT[4:2];
  localparam [2:0] W_DUTY = BLANK_DUTY[4:2];
  localparam [2:0] W_DUTY_SEQ = BLANK_DUTY_SEQ[4:2];
  localparam [2:0] W_STATUS = BLANK_STATUS[4:2];

  localparam [BLANK_TOTAL_W-1:0] COUNT_MAX = {BLANK_TOTAL_W{1'b1}};
  localparam [BLANK_RUN_W-1:0] RUN_MAX = BLANK_RUN_MAX[BLANK_RUN_W-1:0];

  // Phase steps as a one-hot ring, aligned on every tick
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

  // Register access
  wire                     req_hit;
  reg                      commit_valid_q;
  reg  [              2:0] commit_word_q;
  reg  [             31:0] commit_data_q;
  reg                      commit_train_q;
  reg  [             31:0] ctrl_q;
  reg  [             31:0] threshold_q;
  reg  [             31:0] guard_q;
  reg  [             31:0] read_data;
  wire [              2:0] req_word;
  wire                     req_read_only;
  wire                     req_train;

  // Live state read by the host, declared with its logic below
  reg  [BLANK_FLOOR_W-1:0] floor_q;
  reg  [BLANK_TOTAL_W-1:0] count_q;
  reg  [ BLANK_DUTY_W-1:0] duty_last_q;
  reg  [             31:0] duty_seq_q;
  reg  [BLANK_TRAIN_W-1:0] train_q;

  assign req_hit = unit_req_valid && unit_req_sel == SEL_BLANKER &&
      unit_req_addr[UNIT_ADDR_W-1:UNIT_SLICE_W] == SLICE;
  assign req_word = unit_req_addr[4:2];
  assign req_read_only = req_word == W_DUTY || req_word == W_DUTY_SEQ || req_word == W_STATUS;

  // A control write that turns the blanker on trains it as TRAIN does, so the
  // floor is never learned from 0. ctrl_q still holds the last value written,
  // because this cycle's write lands at the same edge.
  assign req_train = unit_req_wdata[BLANK_TRAIN] || (unit_req_wdata[BLANK_EN] && !ctrl_q[BLANK_EN]);

  always @(*) begin
    read_data = 32'd0;
    case (req_word)
      W_CTRL: read_data = ctrl_q;
      W_THRESHOLD: read_data = threshold_q;
      W_GUARD: read_data = guard_q;
      W_FLOOR: read_data[BLANK_FLOOR_W-1:0] = floor_q;
      W_COUNT: read_data = count_q;
      W_DUTY: read_data[BLANK_DUTY_W-1:0] = duty_last_q;
      W_DUTY_SEQ: read_data = duty_seq_q;
      default: read_data[BLANK_STATUS_TRAINING] = train_q != {BLANK_TRAIN_W{1'b0}};
    endcase
  end

  // The answer follows the request by one cycle and the host's write
  // response by two. A write is committed in the response cycle, so the
  // sample count it is timed from is the one software sees.
  reg        answer_write_q;
  reg [ 2:0] answer_word_q;
  reg [31:0] answer_data_q;
  reg        answer_train_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blank_rsp_valid <= 1'b0;
      blank_rsp_err   <= 1'b0;
      blank_rsp_rdata <= 32'd0;
      answer_write_q  <= 1'b0;
      answer_word_q   <= 3'd0;
      answer_data_q   <= 32'd0;
      answer_train_q  <= 1'b0;
      commit_valid_q  <= 1'b0;
      commit_word_q   <= 3'd0;
      commit_data_q   <= 32'd0;
      commit_train_q  <= 1'b0;
      ctrl_q          <= 32'd0;
      threshold_q     <= 32'd0;
      guard_q         <= 32'd0;
    end else begin
      blank_rsp_valid <= req_hit;
      blank_rsp_err   <= req_hit && unit_req_write && req_read_only;
      blank_rsp_rdata <= (req_hit && !unit_req_write) ? read_data : 32'd0;
      answer_write_q  <= req_hit && unit_req_write && !req_read_only;
      answer_word_q   <= req_word;
      answer_data_q   <= unit_req_wdata;
      answer_train_q  <= req_train;

      if (req_hit && unit_req_write) begin
        case (req_word)
          W_CTRL: ctrl_q <= unit_req_wdata & BLANK_CTRL_MASK;
          W_THRESHOLD: threshold_q <= unit_req_wdata & BLANK_THRESHOLD_MASK;
          W_GUARD: guard_q <= unit_req_wdata & BLANK_GUARD_MASK;
          default: ;
        endcase
      end

      commit_valid_q <= answer_write_q;
      commit_word_q  <= answer_word_q;
      commit_data_q  <= answer_data_q;
      commit_train_q <= answer_train_q;
    end
  end

  // Settings pipeline. A write committed during sample period m is taken at
  // the end of m, held through m + 1 and made active at the end of m + 1, so
  // it is in force from period m + 2.
  localparam integer SETTINGS_W = 1 + BLANK_SHIFT_W + 5 + BLANK_THRESHOLD_W + BLANK_PRE_W + BLANK_POST_W;

  wire                     commit_ctrl = commit_valid_q && commit_word_q == W_CTRL;
  wire                     commit_threshold = commit_valid_q && commit_word_q == W_THRESHOLD;
  wire                     commit_guard = commit_valid_q && commit_word_q == W_GUARD;
  wire                     commit_floor = commit_valid_q && commit_word_q == W_FLOOR;
  wire                     commit_count = commit_valid_q && commit_word_q == W_COUNT;
  wire                     commit_train = commit_ctrl && commit_train_q;
  wire [BLANK_SHIFT_W-1:0] commit_shift = commit_data_q[BLANK_SHIFT_LSB+:BLANK_SHIFT_W];

  // Settings as one vector: enable, shift, window, threshold, pre, post
  reg  [   SETTINGS_W-1:0] settings_pending_q;
  reg  [   SETTINGS_W-1:0] settings_stage_q;
  reg  [   SETTINGS_W-1:0] settings_next;

  always @(*) begin
    settings_next = settings_pending_q;
    if (commit_ctrl) begin
      settings_next[SETTINGS_W-1-:(1+BLANK_SHIFT_W+5)] = {
        commit_data_q[BLANK_EN], commit_shift, commit_data_q[BLANK_WINDOW_LSB+:5]
      };
    end
    if (commit_threshold) begin
      settings_next[BLANK_PRE_W+BLANK_POST_W+:BLANK_THRESHOLD_W] =
          commit_data_q[BLANK_THRESHOLD_W-1:0];
    end
    if (commit_guard) begin
      settings_next[BLANK_PRE_W+BLANK_POST_W-1:0] = {
        commit_data_q[BLANK_PRE_LSB+:BLANK_PRE_W], commit_data_q[BLANK_POST_LSB+:BLANK_POST_W]
      };
    end
  end

  reg                          restart_pending_q;
  reg                          train_pending_q;
  reg  [    BLANK_SHIFT_W-1:0] train_shift_pending_q;
  reg                          floor_pending_q;
  reg  [    BLANK_FLOOR_W-1:0] floor_value_pending_q;
  reg                          count_pending_q;
  reg  [    BLANK_TOTAL_W-1:0] count_value_pending_q;
  reg                          restart_stage_q;
  reg                          train_stage_q;
  reg  [    BLANK_SHIFT_W-1:0] train_shift_stage_q;
  reg                          floor_stage_q;
  reg  [    BLANK_FLOOR_W-1:0] floor_value_stage_q;
  reg                          count_stage_q;
  reg  [    BLANK_TOTAL_W-1:0] count_value_stage_q;

  reg                          enable_q;
  reg  [    BLANK_SHIFT_W-1:0] shift_q;
  reg  [         WINDOW_W-1:0] window_mask_q;
  reg  [BLANK_THRESHOLD_W-1:0] threshold_active_q;
  reg  [      BLANK_PRE_W-1:0] pre_q;
  reg  [     BLANK_POST_W-1:0] post_q;
  wire [                  4:0] window_field;
  wire [                  4:0] window_size;

  assign window_field = settings_stage_q[BLANK_THRESHOLD_W+BLANK_PRE_W+BLANK_POST_W+:5];
  assign window_size = (window_field < WINDOW_LOW || window_field > WINDOW_HIGH) ?
      WINDOW_HIGH : window_field;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settings_pending_q    <= {SETTINGS_W{1'b0}};
      settings_stage_q      <= {SETTINGS_W{1'b0}};
      restart_pending_q     <= 1'b0;
      train_pending_q       <= 1'b0;
      train_shift_pending_q <= {BLANK_SHIFT_W{1'b0}};
      floor_pending_q       <= 1'b0;
      floor_value_pending_q <= {BLANK_FLOOR_W{1'b0}};
      count_pending_q       <= 1'b0;
      count_value_pending_q <= {BLANK_TOTAL_W{1'b0}};
      restart_stage_q       <= 1'b0;
      train_stage_q         <= 1'b0;
      train_shift_stage_q   <= {BLANK_SHIFT_W{1'b0}};
      floor_stage_q         <= 1'b0;
      floor_value_stage_q   <= {BLANK_FLOOR_W{1'b0}};
      count_stage_q         <= 1'b0;
      count_value_stage_q   <= {BLANK_TOTAL_W{1'b0}};
      enable_q              <= 1'b0;
      shift_q               <= {BLANK_SHIFT_W{1'b0}};
      window_mask_q         <= {WINDOW_W{1'b1}};
      threshold_active_q    <= {BLANK_THRESHOLD_W{1'b0}};
      pre_q                 <= {BLANK_PRE_W{1'b0}};
      post_q                <= {BLANK_POST_W{1'b0}};
    end else if (step_q[PH_SHIFT]) begin
      settings_pending_q <= settings_next;
      settings_stage_q <= settings_next;
      restart_pending_q <= 1'b0;
      train_pending_q <= 1'b0;
      floor_pending_q <= 1'b0;
      count_pending_q <= 1'b0;

      restart_stage_q <= restart_pending_q || commit_ctrl;
      train_stage_q <= train_pending_q || commit_train;
      train_shift_stage_q <= commit_train ? commit_shift : train_shift_pending_q;
      floor_stage_q <= floor_pending_q || commit_floor;
      floor_value_stage_q <= commit_floor ? commit_data_q[BLANK_FLOOR_W-1:0] : floor_value_pending_q;
      count_stage_q <= count_pending_q || commit_count;
      count_value_stage_q <= commit_count ? commit_data_q : count_value_pending_q;

      {enable_q, shift_q} <= settings_stage_q[SETTINGS_W-1-:(1+BLANK_SHIFT_W)];
      window_mask_q <= ~({WINDOW_W{1'b1}} << window_size);
      {threshold_active_q, pre_q, post_q} <=
          settings_stage_q[BLANK_THRESHOLD_W+BLANK_PRE_W+BLANK_POST_W-1:0];
    end else begin
      settings_pending_q <= settings_next;
      if (commit_ctrl) begin
        restart_pending_q <= 1'b1;
      end
      if (commit_train) begin
        train_pending_q       <= 1'b1;
        train_shift_pending_q <= commit_shift;
      end
      if (commit_floor) begin
        floor_pending_q       <= 1'b1;
        floor_value_pending_q <= commit_data_q[BLANK_FLOOR_W-1:0];
      end
      if (commit_count) begin
        count_pending_q       <= 1'b1;
        count_value_pending_q <= commit_data_q;
      end
    end
  end

  // Power of the input and of the presented sample. This register and the
  // detection and floor arithmetic below run free on every cycle, without
  // enables: their inputs hold from the tick to phase 6, so each stage has
  // settled by the phase that reads it (power 1, products 2, sum 3, compare
  // 4, marks and decay 5, update 6).
  reg [         CS_W-1:0] out_i_q;
  reg [         CS_W-1:0] out_q_q;
  reg [         CS_W-1:0] out_raw_i_q;
  reg [         CS_W-1:0] out_raw_q_q;
  reg                     out_flag_q;
  reg                     out_own_q;
  reg                     out_upstream_q;
  reg [BLANK_POWER_W-1:0] power_in_q;
  reg [BLANK_POWER_W-1:0] power_out_q;

  function [BLANK_POWER_W-1:0] power;
    input signed [CS_W-1:0] rail_i;
    input signed [CS_W-1:0] rail_q;
    reg signed [2*CS_W-1:0] square_i;
    reg signed [2*CS_W-1:0] square_q;
    begin
      square_i = rail_i * rail_i;
      square_q = rail_q * rail_q;
      power = square_i[BLANK_POWER_W-1:0] + square_q[BLANK_POWER_W-1:0];
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      power_in_q  <= {BLANK_POWER_W{1'b0}};
      power_out_q <= {BLANK_POWER_W{1'b0}};
    end else begin
      power_in_q  <= power(cond_i, cond_q);
      power_out_q <= power(out_raw_i_q, out_raw_q_q);
    end
  end

  // Detection: power * 2^(k+4) against threshold * floor, the product taken
  // from three slices of the floor so that no stage holds more than one
  // small multiply or one add
  reg  [     LHS_W-1:0] lhs_q;
  reg  [    PART_W-1:0] part_low_q;
  reg  [    PART_W-1:0] part_mid_q;
  reg  [    PART_W-1:0] part_top_q;
  reg  [RHS_HIGH_W-1:0] rhs_high_q;
  reg                   detect_q;
  wire [     RHS_W-1:0] rhs;
  wire [     LHS_W-1:0] power_wide;

  assign power_wide = {{(LHS_W - BLANK_POWER_W) {1'b0}}, power_in_q};
  assign rhs = {rhs_high_q, part_low_q[SLICE_W-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lhs_q      <= {LHS_W{1'b0}};
      part_low_q <= {PART_W{1'b0}};
      part_mid_q <= {PART_W{1'b0}};
      part_top_q <= {PART_W{1'b0}};
      rhs_high_q <= {RHS_HIGH_W{1'b0}};
      detect_q   <= 1'b0;
    end else begin
      lhs_q <= power_wide << ({1'b0, shift_q} + THRESHOLD_SHIFT);
      part_low_q <= threshold_active_q * floor_q[SLICE_W-1:0];
      part_mid_q <= threshold_active_q * floor_q[2*SLICE_W-1:SLICE_W];
      part_top_q <= threshold_active_q * floor_q[BLANK_FLOOR_W-1:2*SLICE_W];
      // No carry out: the whole product is below 2^37.
      rhs_high_q <= {part_top_q, {SLICE_W{1'b0}}} + {{SLICE_W{1'b0}}, part_mid_q}
          + {{(2 * SLICE_W) {1'b0}}, part_low_q[PART_W-1:SLICE_W]};
      detect_q <= enable_q && train_q == {BLANK_TRAIN_W{1'b0}} && !cond_blank &&
          ({{(RHS_W - LHS_W) {1'b0}}, lhs_q} > rhs);
    end
  end

  // Marks. A crossing marks the PRE newest samples in the line, the sample
  // itself, and through the post count the POST samples after it. Entries
  // that hold no sample since reset are never marked, so the blank samples
  // after reset are not counted.
  reg  [ LINE_ADDR_W-1:0] filled_q;
  reg  [        LINE-1:0] own_line_q;
  reg  [        LINE-1:0] upstream_line_q;
  reg                     own_new_q;
  reg  [BLANK_POST_W-1:0] post_count_q;
  wire [        LINE-1:0] pre_mask;

  genvar position;
  generate
    for (position = 0; position < LINE; position = position + 1) begin : g_pre_mask
      assign pre_mask[position] = position < pre_q && position < filled_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      filled_q        <= {LINE_ADDR_W{1'b0}};
      own_line_q      <= {LINE{1'b0}};
      upstream_line_q <= {LINE{1'b1}};
      own_new_q       <= 1'b0;
      post_count_q    <= {BLANK_POST_W{1'b0}};
    end else begin
      if (step_q[PH_MARK]) begin
        if (detect_q) begin
          own_line_q   <= own_line_q | pre_mask;
          own_new_q    <= 1'b1;
          post_count_q <= post_q;
        end else begin
          own_new_q <= post_count_q != {BLANK_POST_W{1'b0}};
          if (post_count_q != {BLANK_POST_W{1'b0}}) begin
            post_count_q <= post_count_q - 1'b1;
          end
        end
      end
      if (step_q[PH_SHIFT]) begin
        if (filled_q != LINE[LINE_ADDR_W-1:0]) begin
          filled_q <= filled_q + 1'b1;
        end
        own_line_q      <= {own_line_q[LINE-2:0], own_new_q};
        upstream_line_q <= {upstream_line_q[LINE-2:0], cond_blank};
      end
    end
  end

  // Sample values wait in a circular buffer. The oldest entry is read in phase
  // 6 and the new sample written over it in phase 7 of the same period.
  reg  [LINE_ADDR_W-1:0] write_addr_q;
  wire [LINE_ADDR_W-1:0] read_addr;
  wire [   SAMPLE_W-1:0] line_data;
  wire                   leave_flag;

  assign read_addr  = write_addr_q + 1'b1;
  assign leave_flag = upstream_line_q[LINE-1] || own_line_q[LINE-1];

  jnd_ram_1r1w #(
      .WIDTH(SAMPLE_W),
      .DEPTH(1 << LINE_ADDR_W)
  ) u_line (
      .clk        (clk),
      .ram_rd_en  (step_q[PH_UPDATE]),
      .ram_rd_addr(read_addr),
      .ram_rd_data(line_data),
      .ram_wr_en  (step_q[PH_SHIFT]),
      .ram_wr_addr(write_addr_q),
      .ram_wr_data({cond_i, cond_q})
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_addr_q   <= {LINE_ADDR_W{1'b0}};
      out_i_q        <= {CS_W{1'b0}};
      out_q_q        <= {CS_W{1'b0}};
      out_raw_i_q    <= {CS_W{1'b0}};
      out_raw_q_q    <= {CS_W{1'b0}};
      out_flag_q     <= 1'b1;
      out_own_q      <= 1'b0;
      out_upstream_q <= 1'b1;
    end else if (step_q[PH_SHIFT]) begin
      write_addr_q   <= write_addr_q + 1'b1;
      out_i_q        <= leave_flag ? {CS_W{1'b0}} : line_data[SAMPLE_W-1:CS_W];
      out_q_q        <= leave_flag ? {CS_W{1'b0}} : line_data[CS_W-1:0];
      out_raw_i_q    <= line_data[SAMPLE_W-1:CS_W];
      out_raw_q_q    <= line_data[CS_W-1:0];
      out_flag_q     <= leave_flag;
      out_own_q      <= own_line_q[LINE-1];
      out_upstream_q <= upstream_line_q[LINE-1];
    end
  end

  assign blank_out_i    = out_i_q;
  assign blank_out_q    = out_q_q;
  assign blank_out_flag = out_flag_q;

  // Excess of own marks over clear samples. At its limit the estimate also
  // learns from marked samples, so that a floor estimate far below the real
  // floor cannot blank the input for good.
  reg  [BLANK_RUN_W-1:0] run_q;
  wire                   run_full = run_q == RUN_MAX;
  wire                   floor_take;

  assign floor_take = enable_q && !out_upstream_q && (!out_own_q || run_full);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q <= {BLANK_RUN_W{1'b0}};
    end else if (step_q[PH_UPDATE]) begin
      if (out_own_q) begin
        if (!run_full) begin
          run_q <= run_q + 1'b1;
        end
      end else if (!out_upstream_q && run_q != {BLANK_RUN_W{1'b0}}) begin
        run_q <= run_q - 1'b1;
      end
    end
  end

  // Floor estimate, from the presented sample before blanking
  reg [BLANK_FLOOR_W-1:0] floor_leak_q;
  reg [BLANK_FLOOR_W-1:0] floor_decay_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      floor_q       <= {BLANK_FLOOR_W{1'b0}};
      floor_leak_q  <= {BLANK_FLOOR_W{1'b0}};
      floor_decay_q <= {BLANK_FLOOR_W{1'b0}};
    end else begin
      floor_leak_q  <= floor_q >> shift_q;
      floor_decay_q <= floor_q - floor_leak_q;
      if (step_q[PH_UPDATE] && floor_take) begin
        floor_q <= floor_decay_q + {{(BLANK_FLOOR_W - BLANK_POWER_W) {1'b0}}, power_out_q};
      end
      if (step_q[PH_SHIFT] && floor_stage_q) begin
        floor_q <= floor_value_stage_q;
      end
    end
  end

  // Training count
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      train_q <= {BLANK_TRAIN_W{1'b0}};
    end else begin
      if (step_q[PH_UPDATE] && train_q != {BLANK_TRAIN_W{1'b0}}) begin
        train_q <= train_q - 1'b1;
      end
      if (step_q[PH_SHIFT] && train_stage_q) begin
        train_q <= {{(BLANK_TRAIN_W - 1) {1'b0}}, 1'b1} << ({1'b0, train_shift_stage_q} + TRAIN_SHIFT);
      end
    end
  end

  // Blanked-sample count and the saturation event
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q      <= {BLANK_TOTAL_W{1'b0}};
      blank_ev_sat <= 1'b0;
    end else begin
      blank_ev_sat <= step_q[PH_UPDATE] && out_own_q && count_q == COUNT_MAX - 1'b1;
      if (step_q[PH_UPDATE] && out_own_q && count_q != COUNT_MAX) begin
        count_q <= count_q + 1'b1;
      end
      if (step_q[PH_SHIFT] && count_stage_q) begin
        count_q <= count_value_stage_q;
      end
    end
  end

  // Duty windows
  reg  [    WINDOW_W-1:0] window_position_q;
  reg  [BLANK_DUTY_W-1:0] duty_count_q;
  reg  [            31:0] duty_seq_next_q;
  wire [BLANK_DUTY_W-1:0] duty_sum = duty_count_q + {{(BLANK_DUTY_W - 1) {1'b0}}, out_own_q};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_position_q <= {WINDOW_W{1'b0}};
      duty_count_q      <= {BLANK_DUTY_W{1'b0}};
      duty_last_q       <= {BLANK_DUTY_W{1'b0}};
      duty_seq_q        <= 32'd0;
      duty_seq_next_q   <= 32'd1;
    end else begin
      duty_seq_next_q <= duty_seq_q + 32'd1;
      if (step_q[PH_UPDATE]) begin
        if (window_position_q == window_mask_q) begin
          window_position_q <= {WINDOW_W{1'b0}};
          duty_count_q      <= {BLANK_DUTY_W{1'b0}};
          duty_last_q       <= duty_sum;
          duty_seq_q        <= duty_seq_next_q;
        end else begin
          window_position_q <= window_position_q + 1'b1;
          duty_count_q      <= duty_sum;
        end
      end
      if (step_q[PH_SHIFT] && restart_stage_q) begin
        window_position_q <= {WINDOW_W{1'b0}};
        duty_count_q      <= {BLANK_DUTY_W{1'b0}};
      end
    end
  end

endmodule
