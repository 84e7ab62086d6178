// Carrier and code NCOs of the eight slots. The code NCO adds the rate in
// stage 1 and hands the chip advance (0 to 2) to the code generator in stage 2.
// The 48-bit carrier add is split over stages 1 and 2, and stage 3 moves the
// cycle count by the carry in the direction of the rate. Each slot's state is
// written back before its next stage 0.
module jnd_engine_nco (
    clk,
    eng_slot_s0,
    eng_start_s0,
    eng_staged_phase_s0,
    eng_staged_frac_s0,
    eng_carr_rate_s0,
    eng_code_rate_s0,
    eng_active_s2,
    eng_slot_s2,
    eng_active_s3,
    eng_slot_s3,
    eng_active_s4,
    eng_slot_s4,
    eng_chip_frac_s1,
    eng_lo_index_s1,
    eng_advance_s2,
    eng_phase_s4,
    eng_cycles_s4,
    eng_frac_s4,
    eng_carr_rate_s4,
    eng_code_rate_s4
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire eng_start_s0;
  input wire [CARR_START_W-1:0] eng_staged_phase_s0;
  input wire [CODE_FRAC_W-1:0] eng_staged_frac_s0;
  input wire [CARR_RATE_W-1:0] eng_carr_rate_s0;
  input wire [CODE_RATE_W-1:0] eng_code_rate_s0;
  input wire eng_active_s2;
  input wire [SLOT_W-1:0] eng_slot_s2;
  input wire eng_active_s3;
  input wire [SLOT_W-1:0] eng_slot_s3;
  input wire eng_active_s4;
  input wire [SLOT_W-1:0] eng_slot_s4;
  output wire [TAP_FRAC_W-1:0] eng_chip_frac_s1;
  output wire [LO_INDEX_W-1:0] eng_lo_index_s1;
  output reg [1:0] eng_advance_s2;
  output reg [CARR_PHASE_W-1:0] eng_phase_s4;
  output reg [CARR_CYCLES_W-1:0] eng_cycles_s4;
  output reg [CODE_FRAC_W-1:0] eng_frac_s4;
  output reg [CARR_RATE_W-1:0] eng_carr_rate_s4;
  output reg [CODE_RATE_W-1:0] eng_code_rate_s4;

  // Per-slot NCO state
  reg [CARR_PHASE_W-1:0] eng_slot_phase[0:SLOTS_PER_ENGINE-1];
  reg [CARR_CYCLES_W-1:0] eng_slot_cycles[0:SLOTS_PER_ENGINE-1];
  reg [CODE_FRAC_W-1:0] eng_slot_frac[0:SLOTS_PER_ENGINE-1];

  // Stage 0 to 1: a start loads the staged phase and fraction
  reg [CARR_PHASE_W-1:0] eng_phase_s1;
  reg [CODE_FRAC_W-1:0] eng_frac_s1;
  reg [CARR_CYCLES_W-1:0] eng_cycles_s1;
  reg [CARR_RATE_W-1:0] eng_carr_rate_s1;
  reg [CODE_RATE_W-1:0] eng_code_rate_s1;

  always @(posedge clk) begin
    eng_phase_s1 <= eng_start_s0 ? {eng_staged_phase_s0, 16'd0} : eng_slot_phase[eng_slot_s0];
    eng_cycles_s1 <= eng_start_s0 ? {CARR_CYCLES_W{1'b0}} : eng_slot_cycles[eng_slot_s0];
    eng_frac_s1 <= eng_start_s0 ? eng_staged_frac_s0 : eng_slot_frac[eng_slot_s0];
    eng_carr_rate_s1 <= eng_carr_rate_s0;
    eng_code_rate_s1 <= eng_code_rate_s0;
  end

  // Stage 1: code NCO add, carrier low half
  assign eng_lo_index_s1  = eng_phase_s1[CARR_PHASE_W-1-:LO_INDEX_W];
  assign eng_chip_frac_s1 = eng_frac_s1[CODE_FRAC_W-1-:TAP_FRAC_W];
  wire [CODE_RATE_W-1:0] eng_rate_sat_s1 = eng_code_rate_s1[CODE_RATE_W-1] ? CODE_RATE_MAX :
      eng_code_rate_s1;
  wire [CODE_FRAC_W+1:0] eng_code_sum_s1 = {2'b00, eng_frac_s1} + {eng_rate_sat_s1, 2'b00};
  wire [24:0] eng_phase_low_s1 = {1'b0, eng_phase_s1[23:0]} + {1'b0, eng_carr_rate_s1[23:0]};

  reg [CARR_PHASE_W-1:0] eng_phase_s2;
  reg [CARR_CYCLES_W-1:0] eng_cycles_s2;
  reg [CARR_CYCLES_W-1:0] eng_cycles_up_s2;
  reg [CARR_CYCLES_W-1:0] eng_cycles_down_s2;
  reg [CODE_FRAC_W-1:0] eng_frac_s2;
  reg [CARR_RATE_W-1:0] eng_carr_rate_s2;
  reg [CODE_RATE_W-1:0] eng_code_rate_s2;
  reg [CODE_FRAC_W-1:0] eng_frac_next_s2;
  reg [23:0] eng_phase_low_s2;
  reg eng_phase_carry_s2;

  always @(posedge clk) begin
    eng_phase_s2 <= eng_phase_s1;
    eng_cycles_s2 <= eng_cycles_s1;
    eng_cycles_up_s2 <= eng_cycles_s1 + 1'b1;
    eng_cycles_down_s2 <= eng_cycles_s1 - 1'b1;
    eng_frac_s2 <= eng_frac_s1;
    eng_carr_rate_s2 <= eng_carr_rate_s1;
    eng_code_rate_s2 <= eng_code_rate_s1;
    eng_advance_s2 <= eng_code_sum_s1[CODE_FRAC_W+1:CODE_FRAC_W];
    eng_frac_next_s2 <= eng_code_sum_s1[CODE_FRAC_W-1:0];
    eng_phase_low_s2 <= eng_phase_low_s1[23:0];
    eng_phase_carry_s2 <= eng_phase_low_s1[24];
  end

  // Stage 2: carrier high half
  wire [24:0] eng_phase_high_s2 = {1'b0, eng_phase_s2[47:24]} + {1'b0, eng_carr_rate_s2[47:24]} +
      {24'd0, eng_phase_carry_s2};

  reg [CARR_PHASE_W-1:0] eng_phase_s3;
  reg [CARR_CYCLES_W-1:0] eng_cycles_s3;
  reg [CARR_CYCLES_W-1:0] eng_cycles_step_s3;
  reg [CODE_FRAC_W-1:0] eng_frac_s3;
  reg [CARR_RATE_W-1:0] eng_carr_rate_s3;
  reg [CODE_RATE_W-1:0] eng_code_rate_s3;
  reg [CARR_PHASE_W-1:0] eng_phase_next_s3;
  reg eng_phase_carry_s3;

  always @(posedge clk) begin
    eng_phase_s3 <= eng_phase_s2;
    eng_cycles_s3 <= eng_cycles_s2;
    eng_cycles_step_s3 <= eng_carr_rate_s2[CARR_RATE_W-1] ? eng_cycles_down_s2 : eng_cycles_up_s2;
    eng_frac_s3 <= eng_frac_s2;
    eng_carr_rate_s3 <= eng_carr_rate_s2;
    eng_code_rate_s3 <= eng_code_rate_s2;
    eng_phase_next_s3 <= {eng_phase_high_s2[23:0], eng_phase_low_s2};
    eng_phase_carry_s3 <= eng_phase_high_s2[24];
  end

  // Stage 3: carrier cycles count wraps in the direction of the rate
  wire eng_rate_negative_s3 = eng_carr_rate_s3[CARR_RATE_W-1];
  wire eng_wrap_s3 = eng_rate_negative_s3 ? !eng_phase_carry_s3 : eng_phase_carry_s3;

  reg [CARR_CYCLES_W-1:0] eng_cycles_next_s4;

  always @(posedge clk) begin
    eng_phase_s4 <= eng_phase_s3;
    eng_cycles_s4 <= eng_cycles_s3;
    eng_frac_s4 <= eng_frac_s3;
    eng_carr_rate_s4 <= eng_carr_rate_s3;
    eng_code_rate_s4 <= eng_code_rate_s3;
    eng_cycles_next_s4 <= eng_wrap_s3 ? eng_cycles_step_s3 : eng_cycles_s3;
  end

  // Write-back of the fraction, the phase and the cycle count
  always @(posedge clk) begin
    if (eng_active_s2) begin
      eng_slot_frac[eng_slot_s2] <= eng_frac_next_s2;
    end
    if (eng_active_s3) begin
      eng_slot_phase[eng_slot_s3] <= eng_phase_next_s3;
    end
    if (eng_active_s4) begin
      eng_slot_cycles[eng_slot_s4] <= eng_cycles_next_s4;
    end
  end

endmodule
