// Slot identity, channel state, generation, sample and status word of the slot
// in each pipeline stage, carried from stage 0 to stage 6.
module jnd_engine_carry (
    clk,
    rst_n,
    eng_valid_s0,
    eng_active_s0,
    eng_start_s0,
    eng_clear_s0,
    eng_reload_s0,
    eng_restart_s0,
    eng_slot_s0,
    eng_state_s0,
    eng_gen_s0,
    eng_status_s0,
    eng_proc_epoch,
    eng_proc_sample_next,
    eng_active_s2,
    eng_start_s2,
    eng_slot_s2,
    eng_active_s3,
    eng_slot_s3,
    eng_valid_s4,
    eng_active_s4,
    eng_start_s4,
    eng_clear_s4,
    eng_reload_s4,
    eng_slot_s4,
    eng_state_s4,
    eng_gen_s4,
    eng_epoch_s4,
    eng_status_s4,
    eng_active_s5,
    eng_slot_s5,
    eng_slot_s6,
    eng_gen_s6,
    eng_sample_next_s6
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire eng_valid_s0;
  input wire eng_active_s0;
  input wire eng_start_s0;
  input wire eng_clear_s0;
  input wire eng_reload_s0;
  input wire eng_restart_s0;
  input wire [SLOT_W-1:0] eng_slot_s0;
  input wire [CH_STATE_W-1:0] eng_state_s0;
  input wire [GEN_W-1:0] eng_gen_s0;
  input wire [STATUS_W-1:0] eng_status_s0;
  input wire eng_proc_epoch;
  input wire [SAMPLE_COUNT_W-1:0] eng_proc_sample_next;
  output reg eng_active_s2;
  output reg eng_start_s2;
  output reg [SLOT_W-1:0] eng_slot_s2;
  output reg eng_active_s3;
  output reg [SLOT_W-1:0] eng_slot_s3;
  output reg eng_valid_s4;
  output reg eng_active_s4;
  output reg eng_start_s4;
  output reg eng_clear_s4;
  output reg eng_reload_s4;
  output reg [SLOT_W-1:0] eng_slot_s4;
  output reg [CH_STATE_W-1:0] eng_state_s4;
  output reg [GEN_W-1:0] eng_gen_s4;
  output reg eng_epoch_s4;
  output reg [STATUS_W-1:0] eng_status_s4;
  output reg eng_active_s5;
  output reg [SLOT_W-1:0] eng_slot_s5;
  output reg [SLOT_W-1:0] eng_slot_s6;
  output reg [GEN_W-1:0] eng_gen_s6;
  output reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s6;

  reg eng_valid_s1;
  reg eng_active_s1;
  reg eng_start_s1;
  reg eng_clear_s1;
  reg eng_reload_s1;
  reg [SLOT_W-1:0] eng_slot_s1;
  reg [CH_STATE_W-1:0] eng_state_s1;
  reg [GEN_W-1:0] eng_gen_s1;
  reg eng_epoch_s1;
  reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s1;
  reg [STATUS_W-1:0] eng_status_s1;
  reg eng_valid_s2;
  reg eng_clear_s2;
  reg eng_reload_s2;
  reg [CH_STATE_W-1:0] eng_state_s2;
  reg [GEN_W-1:0] eng_gen_s2;
  reg eng_epoch_s2;
  reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s2;
  reg [STATUS_W-1:0] eng_status_s2;
  reg eng_valid_s3;
  reg eng_start_s3;
  reg eng_clear_s3;
  reg eng_reload_s3;
  reg [CH_STATE_W-1:0] eng_state_s3;
  reg [GEN_W-1:0] eng_gen_s3;
  reg eng_epoch_s3;
  reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s3;
  reg [STATUS_W-1:0] eng_status_s3;
  reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s4;
  reg [GEN_W-1:0] eng_gen_s5;
  reg [SAMPLE_COUNT_W-1:0] eng_sample_next_s5;

  // Valid and active flags
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eng_valid_s1  <= 1'b0;
      eng_active_s1 <= 1'b0;
      eng_valid_s2  <= 1'b0;
      eng_active_s2 <= 1'b0;
      eng_valid_s3  <= 1'b0;
      eng_active_s3 <= 1'b0;
      eng_valid_s4  <= 1'b0;
      eng_active_s4 <= 1'b0;
      eng_active_s5 <= 1'b0;
    end else begin
      eng_valid_s1  <= eng_valid_s0;
      eng_active_s1 <= eng_valid_s0 && eng_active_s0;
      eng_valid_s2  <= eng_valid_s1;
      eng_active_s2 <= eng_active_s1;
      eng_valid_s3  <= eng_valid_s2;
      eng_active_s3 <= eng_active_s2;
      eng_valid_s4  <= eng_valid_s3;
      eng_active_s4 <= eng_active_s3;
      eng_active_s5 <= eng_active_s4;
    end
  end

  // Stage 1: a restart moves the generation
  always @(posedge clk) begin
    eng_start_s1 <= eng_start_s0;
    eng_clear_s1 <= eng_clear_s0;
    eng_reload_s1 <= eng_reload_s0;
    eng_slot_s1 <= eng_slot_s0;
    eng_state_s1 <= eng_active_s0 ? CH_ACTIVE : eng_state_s0;
    eng_gen_s1 <= eng_restart_s0 ? eng_gen_s0 + 1'b1 : eng_gen_s0;
    eng_epoch_s1 <= eng_proc_epoch;
    eng_sample_next_s1 <= eng_proc_sample_next;
    eng_status_s1 <= eng_status_s0;
  end

  // Stages 2 to 4
  always @(posedge clk) begin
    eng_start_s2 <= eng_start_s1;
    eng_clear_s2 <= eng_clear_s1;
    eng_reload_s2 <= eng_reload_s1;
    eng_slot_s2 <= eng_slot_s1;
    eng_state_s2 <= eng_state_s1;
    eng_gen_s2 <= eng_gen_s1;
    eng_epoch_s2 <= eng_epoch_s1;
    eng_sample_next_s2 <= eng_sample_next_s1;
    eng_status_s2 <= eng_status_s1;

    eng_start_s3 <= eng_start_s2;
    eng_clear_s3 <= eng_clear_s2;
    eng_reload_s3 <= eng_reload_s2;
    eng_slot_s3 <= eng_slot_s2;
    eng_state_s3 <= eng_state_s2;
    eng_gen_s3 <= eng_gen_s2;
    eng_epoch_s3 <= eng_epoch_s2;
    eng_sample_next_s3 <= eng_sample_next_s2;
    eng_status_s3 <= eng_status_s2;

    eng_start_s4 <= eng_start_s3;
    eng_clear_s4 <= eng_clear_s3;
    eng_reload_s4 <= eng_reload_s3;
    eng_slot_s4 <= eng_slot_s3;
    eng_state_s4 <= eng_state_s3;
    eng_gen_s4 <= eng_gen_s3;
    eng_epoch_s4 <= eng_epoch_s3;
    eng_sample_next_s4 <= eng_sample_next_s3;
    eng_status_s4 <= eng_status_s3;
  end

  // Stages 5 and 6
  always @(posedge clk) begin
    eng_slot_s5 <= eng_slot_s4;
    eng_gen_s5 <= eng_gen_s4;
    eng_sample_next_s5 <= eng_sample_next_s4;
    eng_slot_s6 <= eng_slot_s5;
    eng_gen_s6 <= eng_gen_s5;
    eng_sample_next_s6 <= eng_sample_next_s5;
  end

endmodule
