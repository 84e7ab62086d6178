// The seven complex accumulators, saturation flags and pilot blank count of the
// eight slots. Stage 4 reads the slot's sums, taking those of a completed
// integration as zero, and prepares a carry-select add. Stage 5 adds the
// wipe-off values with saturation at the 32-bit limits and writes back.
module jnd_engine_acc (
    clk,
    eng_slot_s4,
    eng_pilot_fresh_s4,
    eng_data_fresh_s4,
    eng_active_s5,
    eng_slot_s5,
    eng_blank_s5,
    eng_value_i_s5,
    eng_value_q_s5,
    eng_sum_s6,
    eng_sat_s6,
    eng_blank_count_s6
);

  `include "jnd_defs.vh"

  localparam integer ACCS_W = NUM_ACC * 2 * ACC_W;
  localparam [BLANK_COUNT_W-1:0] BLANK_MAX = {BLANK_COUNT_W{1'b1}};

  input wire clk;
  input wire [SLOT_W-1:0] eng_slot_s4;
  input wire eng_pilot_fresh_s4;
  input wire eng_data_fresh_s4;
  input wire eng_active_s5;
  input wire [SLOT_W-1:0] eng_slot_s5;
  input wire eng_blank_s5;
  input wire [NUM_ACC*WIPE_W-1:0] eng_value_i_s5;
  input wire [NUM_ACC*WIPE_W-1:0] eng_value_q_s5;
  output reg [ACCS_W-1:0] eng_sum_s6;
  output reg [NUM_ACC-1:0] eng_sat_s6;
  output reg [BLANK_COUNT_W-1:0] eng_blank_count_s6;

  integer acc;
  integer rail;

  // Per-slot sums
  reg [ACCS_W-1:0] eng_slot_acc[0:SLOTS_PER_ENGINE-1];
  reg [NUM_ACC-1:0] eng_slot_sat[0:SLOTS_PER_ENGINE-1];
  reg [BLANK_COUNT_W-1:0] eng_slot_blank[0:SLOTS_PER_ENGINE-1];

  // The slot's accumulators are read a stage early, which keeps the 8:1 mux
  // out of the add, and those that completed on the last sample start from zero
  // here rather than being cleared on their way back.
  wire [NUM_ACC-1:0] eng_fresh_s4 = {
    eng_pilot_fresh_s4, eng_data_fresh_s4, {NUM_TAPS{eng_pilot_fresh_s4}}
  };
  reg [ACCS_W-1:0] eng_acc_base_s4;
  reg [NUM_ACC-1:0] eng_sat_base_s4;

  always @(*) begin
    eng_acc_base_s4 = eng_slot_acc[eng_slot_s4];
    eng_sat_base_s4 = eng_slot_sat[eng_slot_s4] & ~eng_fresh_s4;
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      if (eng_fresh_s4[acc]) begin
        eng_acc_base_s4[2*ACC_W*acc+:2*ACC_W] = {2 * ACC_W{1'b0}};
      end
    end
  end

  // Accumulator bases split for a carry-select add: an 11-bit value moves the
  // upper 21 bits by -1, 0 or +1 only, so both neighbours and the limit flags
  // are prepared here and stage 5 keeps just the 11-bit add.
  localparam integer RAILS = 2 * NUM_ACC;
  localparam integer HIGH_W = ACC_W - WIPE_W;
  localparam [HIGH_W-1:0] HIGH_MAX = {1'b0, {(HIGH_W - 1) {1'b1}}};
  localparam [HIGH_W-1:0] HIGH_MIN = {1'b1, {(HIGH_W - 1) {1'b0}}};
  reg [RAILS*WIPE_W-1:0] eng_base_low_s4;
  reg [RAILS*HIGH_W-1:0] eng_base_high_s4;
  reg [RAILS*HIGH_W-1:0] eng_base_inc_s4;
  reg [RAILS*HIGH_W-1:0] eng_base_dec_s4;
  reg [RAILS-1:0] eng_base_max_s4;
  reg [RAILS-1:0] eng_base_min_s4;
  reg [HIGH_W-1:0] eng_high_s4;

  always @(*) begin
    eng_high_s4 = {HIGH_W{1'b0}};
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      eng_high_s4 = eng_acc_base_s4[ACC_W*rail+WIPE_W+:HIGH_W];
      eng_base_low_s4[WIPE_W*rail+:WIPE_W] = eng_acc_base_s4[ACC_W*rail+:WIPE_W];
      eng_base_high_s4[HIGH_W*rail+:HIGH_W] = eng_high_s4;
      eng_base_inc_s4[HIGH_W*rail+:HIGH_W] = eng_high_s4 + 1'b1;
      eng_base_dec_s4[HIGH_W*rail+:HIGH_W] = eng_high_s4 - 1'b1;
      eng_base_max_s4[rail] = (eng_high_s4 == HIGH_MAX);
      eng_base_min_s4[rail] = (eng_high_s4 == HIGH_MIN);
    end
  end

  reg [RAILS*WIPE_W-1:0] eng_base_low_s5;
  reg [RAILS*HIGH_W-1:0] eng_base_high_s5;
  reg [RAILS*HIGH_W-1:0] eng_base_inc_s5;
  reg [RAILS*HIGH_W-1:0] eng_base_dec_s5;
  reg [RAILS-1:0] eng_base_max_s5;
  reg [RAILS-1:0] eng_base_min_s5;
  reg [NUM_ACC-1:0] eng_sat_base_s5;
  reg [BLANK_COUNT_W-1:0] eng_blank_base_s5;

  always @(posedge clk) begin
    eng_base_low_s5   <= eng_base_low_s4;
    eng_base_high_s5  <= eng_base_high_s4;
    eng_base_inc_s5   <= eng_base_inc_s4;
    eng_base_dec_s5   <= eng_base_dec_s4;
    eng_base_max_s5   <= eng_base_max_s4;
    eng_base_min_s5   <= eng_base_min_s4;
    eng_sat_base_s5   <= eng_sat_base_s4;
    eng_blank_base_s5 <= eng_pilot_fresh_s4 ? {BLANK_COUNT_W{1'b0}} : eng_slot_blank[eng_slot_s4];
  end

  // Stage 5: accumulate, saturating at the 32-bit limits
  reg [ACCS_W-1:0] eng_sum_s5;
  reg [NUM_ACC-1:0] eng_overflow_s5;
  reg [RAILS*WIPE_W-1:0] eng_value_s5;
  reg [WIPE_W:0] eng_low_s5;
  reg eng_negative_s5;

  always @(*) begin
    eng_sum_s5 = {ACCS_W{1'b0}};
    eng_overflow_s5 = {NUM_ACC{1'b0}};
    eng_low_s5 = {(WIPE_W + 1) {1'b0}};
    eng_negative_s5 = 1'b0;
    for (acc = 0; acc < NUM_ACC; acc = acc + 1) begin
      eng_value_s5[WIPE_W*(2*acc)+:WIPE_W]   = eng_value_i_s5[WIPE_W*acc+:WIPE_W];
      eng_value_s5[WIPE_W*(2*acc+1)+:WIPE_W] = eng_value_q_s5[WIPE_W*acc+:WIPE_W];
    end
    for (rail = 0; rail < RAILS; rail = rail + 1) begin
      eng_negative_s5 = eng_value_s5[WIPE_W*rail+WIPE_W-1];
      eng_low_s5 = {1'b0, eng_base_low_s5[WIPE_W*rail+:WIPE_W]} +
          {1'b0, eng_value_s5[WIPE_W*rail+:WIPE_W]};
      if (!eng_negative_s5 && eng_low_s5[WIPE_W] && eng_base_max_s5[rail]) begin
        eng_sum_s5[ACC_W*rail+:ACC_W] = {1'b0, {(ACC_W - 1) {1'b1}}};
        eng_overflow_s5[rail/2] = 1'b1;
      end else if (eng_negative_s5 && !eng_low_s5[WIPE_W] && eng_base_min_s5[rail]) begin
        eng_sum_s5[ACC_W*rail+:ACC_W] = {1'b1, {(ACC_W - 1) {1'b0}}};
        eng_overflow_s5[rail/2] = 1'b1;
      end else if (eng_negative_s5 == eng_low_s5[WIPE_W]) begin
        eng_sum_s5[ACC_W*rail+:ACC_W] = {
          eng_base_high_s5[HIGH_W*rail+:HIGH_W], eng_low_s5[WIPE_W-1:0]
        };
      end else if (eng_low_s5[WIPE_W]) begin
        eng_sum_s5[ACC_W*rail+:ACC_W] = {
          eng_base_inc_s5[HIGH_W*rail+:HIGH_W], eng_low_s5[WIPE_W-1:0]
        };
      end else begin
        eng_sum_s5[ACC_W*rail+:ACC_W] = {
          eng_base_dec_s5[HIGH_W*rail+:HIGH_W], eng_low_s5[WIPE_W-1:0]
        };
      end
    end
  end

  wire [NUM_ACC-1:0] eng_sat_s5 = eng_sat_base_s5 | eng_overflow_s5;
  wire [BLANK_COUNT_W-1:0] eng_blank_count_s5 = (eng_blank_s5 && (eng_blank_base_s5 != BLANK_MAX)) ?
      eng_blank_base_s5 + 1'b1 : eng_blank_base_s5;

  always @(posedge clk) begin
    eng_sum_s6 <= eng_sum_s5;
    eng_sat_s6 <= eng_sat_s5;
    eng_blank_count_s6 <= eng_blank_count_s5;
  end

  // Write-back
  always @(posedge clk) begin
    if (eng_active_s5) begin
      eng_slot_acc[eng_slot_s5]   <= eng_sum_s5;
      eng_slot_sat[eng_slot_s5]   <= eng_sat_s5;
      eng_slot_blank[eng_slot_s5] <= eng_blank_count_s5;
    end
  end

endmodule
