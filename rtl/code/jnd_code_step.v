// Advance of one code stream by up to two chips. Both LFSRs are stepped twice
// in a chain, each step deciding on its own whether register A reloads (short
// cycle or epoch end) and whether register B reloads (epoch end). A memory
// code takes its chips from the bits of the current, next and first words
// instead. The new window holds the chips that the advance brought in.
module jnd_code_step (
    // Advance
    input wire [1:0] cg_step_s1,
    input wire       cg_prep_s1,
    input wire       cg_wrap1_s1,
    input wire       cg_wrap2_s1,
    input wire [5:0] cg_pos_in_word_s1,

    // Code definition
    input wire        cg_mem_s1,
    input wire [24:0] cg_taps_a_s1,
    input wire [24:0] cg_taps_b_s1,
    input wire [24:0] cg_top_a_s1,
    input wire [24:0] cg_top_b_s1,
    input wire [24:0] cg_init_a_s1,
    input wire [24:0] cg_init_b_s1,
    input wire        cg_short_en_s1,
    input wire [12:0] cg_short_last_s1,

    // Stream state before the advance
    input wire [24:0] cg_lfsr_a_s1,
    input wire [24:0] cg_lfsr_b_s1,
    input wire [12:0] cg_short_s1,
    input wire [ 4:0] cg_win_s1,

    // Memory-code bits: {next word bits 1:0, head + 2, head + 1, first word bits 1:0}
    input wire [5:0] cg_mem_bits_s1,

    // Stream state after the advance
    output reg [ 4:0] cg_win_new_s1,
    output reg [24:0] cg_lfsr_a_new_s1,
    output reg [24:0] cg_lfsr_b_new_s1,
    output reg [12:0] cg_short_new_s1
);

  `include "jnd_defs.vh"

  function [LFSR_W-1:0] lfsr_step;
    input [LFSR_W-1:0] state;
    input [LFSR_W-1:0] taps;
    input [LFSR_W-1:0] top;
    begin
      lfsr_step = ((state >> 1) & ~top) | ({LFSR_W{^(state & taps)}} & top);
    end
  endfunction

  // Two LFSR steps
  wire reload_a1 = cg_wrap1_s1 || (cg_short_en_s1 && cg_short_s1 == cg_short_last_s1);
  wire [A_SHORT_W-1:0] short_count1 = reload_a1 ? {A_SHORT_W{1'b0}} : cg_short_s1 + 13'd1;
  wire [LFSR_W-1:0] lfsr_a1 = reload_a1 ? cg_init_a_s1 : lfsr_step(
      cg_lfsr_a_s1, cg_taps_a_s1, cg_top_a_s1
  );
  wire [LFSR_W-1:0] lfsr_b1 = cg_wrap1_s1 ? cg_init_b_s1 : lfsr_step(
      cg_lfsr_b_s1, cg_taps_b_s1, cg_top_b_s1
  );
  wire reload_a2 = cg_wrap2_s1 || (cg_short_en_s1 && short_count1 == cg_short_last_s1);
  wire [A_SHORT_W-1:0] short_count2 = reload_a2 ? {A_SHORT_W{1'b0}} : short_count1 + 13'd1;
  wire [LFSR_W-1:0] lfsr_a2 = reload_a2 ? cg_init_a_s1 : lfsr_step(
      lfsr_a1, cg_taps_a_s1, cg_top_a_s1
  );
  wire [LFSR_W-1:0] lfsr_b2 = cg_wrap2_s1 ? cg_init_b_s1 : lfsr_step(
      lfsr_b1, cg_taps_b_s1, cg_top_b_s1
  );

  // Memory chips; after a wrap the chips come from the first word
  wire [5:0] bits = cg_mem_bits_s1;
  wire mem_chip1 = cg_wrap1_s1 ? bits[0] : (cg_pos_in_word_s1 == 6'd63 ? bits[4] : bits[2]);
  wire mem_chip2 = cg_wrap1_s1 ? bits[1] : (cg_wrap2_s1 ? bits[0] :
      (cg_pos_in_word_s1 == 6'd62 ? bits[4] : (cg_pos_in_word_s1 == 6'd63 ? bits[5] : bits[3])));

  wire chip0 = cg_mem_s1 ? bits[0] : (cg_lfsr_a_s1[0] ^ cg_lfsr_b_s1[0]);
  wire chip1 = cg_mem_s1 ? mem_chip1 : (lfsr_a1[0] ^ lfsr_b1[0]);
  wire chip2 = cg_mem_s1 ? mem_chip2 : (lfsr_a2[0] ^ lfsr_b2[0]);

  // New state
  always @(*) begin
    case (cg_step_s1)
      2'd0: begin
        cg_win_new_s1    = cg_win_s1;
        cg_lfsr_a_new_s1 = cg_lfsr_a_s1;
        cg_lfsr_b_new_s1 = cg_lfsr_b_s1;
        cg_short_new_s1  = cg_short_s1;
      end
      2'd1: begin
        cg_win_new_s1    = {chip1, cg_win_s1[4:1]};
        cg_lfsr_a_new_s1 = lfsr_a1;
        cg_lfsr_b_new_s1 = lfsr_b1;
        cg_short_new_s1  = short_count1;
      end
      default: begin
        cg_win_new_s1    = {chip2, chip1, cg_win_s1[4:2]};
        cg_lfsr_a_new_s1 = lfsr_a2;
        cg_lfsr_b_new_s1 = lfsr_b2;
        cg_short_new_s1  = short_count2;
      end
    endcase
    if (cg_prep_s1) begin
      cg_win_new_s1 = {chip2, chip1, chip0, 2'b00};
    end
  end

endmodule
