// Loop datapath: one issued dump in, one update, symbol and state write out.
// Issues come at least eight cycles apart, so a plain register holds its value
// for eight cycles; values read later also go into eight-entry arrays indexed by
// a three-bit issue tag and are fetched a cycle before use. The four CORDIC
// vectors of an issue share one CORDIC, and the update leaves 92 cycles after
// the issue. Values read 64 cycles or more after their write use 16-entry arrays.
module jnd_loop_dp #(
    parameter integer DR_WIDTH = 749,
    parameter integer UP_WIDTH = 128
) (
    input wire clk,
    input wire rst_n,

    // Issue, state and dump
    input wire                dp_issue,
    input wire [         5:0] dp_issue_ch,
    input wire                dp_issue_vflag,
    input wire [       767:0] dp_state_rdata,
    input wire [DR_WIDTH-1:0] dp_dump_data,

    // Profile of the dump
    output wire [  2:0] dp_prof_sel,
    input  wire [447:0] dp_prof_words,

    // Sync engine
    output wire [5:0] dp_sync_ch,
    input  wire       sync_look_done,
    input  wire       sync_look_found,
    input  wire [6:0] sync_look_poff,
    input  wire [6:0] sync_look_doff,
    input  wire       sync_look_pol,
    input  wire [7:0] sync_look_gen,
    input  wire       sync_look_busy,
    output wire       dp_sync_launch,
    output wire       dp_sync_clear,
    output wire [5:0] dp_sync_launch_ch,

    // State write
    output wire         dp_wr_valid,
    output wire [  5:0] dp_wr_ch,
    output wire [767:0] dp_wr_data,

    // Outputs
    output wire                upd_valid,
    output wire [UP_WIDTH-1:0] upd_data,
    output wire                sym_valid,
    output wire [       127:0] sym_data,
    output wire                loop_lock_loss,
    output wire [         5:0] loop_lock_loss_ch
);

  `include "jnd_defs.vh"

  localparam integer DEPTH = 92;

  // Issue valid and tag pipelines
  // pv[k] and tag_d[k] belong to the issue that is in its cycle k
  reg     [DEPTH-1:1] pv_q;
  wire    [DEPTH-1:0] pv = {pv_q, dp_issue};
  reg     [      3:0] lp_tag_q;
  reg     [      3:0] tag_q                 [1:DEPTH-1];
  wire    [      3:0] ltag_d                [0:DEPTH-1];
  wire    [      2:0] tag_d                 [0:DEPTH-1];
  integer             stage_index;
  genvar tag_index;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pv_q     <= {(DEPTH - 1) {1'b0}};
      lp_tag_q <= 4'd0;
    end else begin
      pv_q <= pv[DEPTH-2:0];
      if (dp_issue) begin
        lp_tag_q <= lp_tag_q + 4'd1;
      end
    end
  end

  always @(posedge clk) begin
    tag_q[1] <= lp_tag_q;
    for (stage_index = 2; stage_index < DEPTH; stage_index = stage_index + 1) begin
      tag_q[stage_index] <= tag_q[stage_index-1];
    end
  end

  // Arrays read more than 64 cycles after their write have 16 entries and take
  // the whole four-bit tag, the others take its low three bits
  assign ltag_d[0] = lp_tag_q;
  generate
    for (tag_index = 1; tag_index < DEPTH; tag_index = tag_index + 1) begin : g_tag
      assign ltag_d[tag_index] = tag_q[tag_index];
    end
    for (tag_index = 0; tag_index < DEPTH; tag_index = tag_index + 1) begin : g_short_tag
      assign tag_d[tag_index] = ltag_d[tag_index][2:0];
    end
  endgenerate

  // Tag of the issue in each cycle
  wire [3:0] t3 = ltag_d[3];
  wire [3:0] t43 = ltag_d[43];
  wire [3:0] t91 = ltag_d[91];

  // Helpers
  // Signed 16 by 16 product of the cross and dot terms in three cycles: four
  // 16 by 4 nibble products, their sums per byte, and the sum of the two bytes.
  // A 16 by 8 product in one cycle missed the clock at the slow corner.
  function [79:0] part_nibbles;
    input [15:0] left;
    input [15:0] right;
    reg [19:0] nibble0;
    reg [19:0] nibble1;
    reg [19:0] nibble2;
    reg [19:0] nibble3;
    begin
      nibble0 = $signed(left) * $signed({1'b0, right[3:0]});
      nibble1 = $signed(left) * $signed({1'b0, right[7:4]});
      nibble2 = $signed(left) * $signed({1'b0, right[11:8]});
      nibble3 = $signed(left) * $signed(right[15:12]);
      part_nibbles = {nibble3, nibble2, nibble1, nibble0};
    end
  endfunction

  // The byte product from its two nibble products
  function [23:0] nibble_sum;
    input [39:0] nibbles;
    begin
      nibble_sum = {{4{nibbles[19]}}, nibbles[19:0]} + {nibbles[39:20], 4'd0};
    end
  endfunction

  function [31:0] part_sum;
    input [23:0] low;
    input [23:0] high;
    begin
      part_sum = {{8{low[23]}}, low} + {high, 8'd0};
    end
  endfunction

  function [15:0] sat_shift16;
    input [31:0] value;
    input [3:0] shift;
    reg signed [31:0] shifted;
    begin
      shifted = $signed(value) >>> shift;
      if (shifted > 32'sd32767) begin
        sat_shift16 = 16'h7FFF;
      end else if (shifted < -32'sd32767) begin
        sat_shift16 = 16'h8001;
      end else begin
        sat_shift16 = shifted[15:0];
      end
    end
  endfunction

  // Half-cycle fold on the top 16 bits of a binary angle
  function [15:0] fold_angle;
    input [15:0] angle;
    begin
      if (angle[15] != angle[14]) begin
        fold_angle = angle ^ 16'h8000;
      end else begin
        fold_angle = angle;
      end
    end
  endfunction

  // ---------------------------------------------------------------------
  // Cycles 0 to 2: channel, loop state and dump
  reg [5:0] lp_ch_s1[0:15];
  reg lp_vflag_s1[0:7];
  // The sync job fields of the state word are read by the sync engine only
  /* verilator lint_off UNUSEDSIGNAL */
  reg [767:0] lp_st_q;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [DR_WIDTH-1:0] lp_dr_q;

  always @(posedge clk) begin
    if (dp_issue) begin
      lp_ch_s1[lp_tag_q]    <= dp_issue_ch;
      lp_vflag_s1[lp_tag_q[2:0]] <= dp_issue_vflag;
    end
    if (pv[1]) begin
      lp_st_q <= dp_state_rdata;
    end
    if (pv[2]) begin
      lp_dr_q <= dp_dump_data;
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 3: dump fields, pull-in defaults, profile snapshot
  wire dr_pilot = lp_dr_q[DR_PILOT_DONE];
  wire dr_data_done = lp_dr_q[DR_DATA_DONE];
  wire dr_data_full = lp_dr_q[DR_DATA_FULL];
  wire dr_first = lp_dr_q[DR_FIRST];
  wire dr_warm = lp_dr_q[DR_WARM];
  wire [1:0] dr_warm_ladder = lp_dr_q[DR_WARM_LADDER_LSB+:2];
  wire [47:0] dr_carr_rate = lp_dr_q[DR_CARR_RATE_LSB+:48];
  wire [31:0] dr_code_rate = lp_dr_q[DR_CODE_RATE_LSB+:32];
  wire [6:0] dr_poff = lp_dr_q[DR_PILOT_OFF_LSB+:7];
  wire [6:0] dr_doff = lp_dr_q[DR_DATA_OFF_LSB+:7];
  wire [6:0] dr_ppos = lp_dr_q[DR_PILOT_POS_LSB+:7];
  wire [6:0] dr_dpos = lp_dr_q[DR_DATA_POS_LSB+:7];
  wire [4:0] dr_plen = lp_dr_q[DR_PILOT_LEN_LSB+:5];
  wire dr_wipe = lp_dr_q[DR_WIPE];
  wire dr_long = lp_dr_q[DR_LONG];
  wire dr_pol = lp_dr_q[DR_POLARITY];
  wire [2:0] dr_prof = lp_dr_q[DR_PROFILE_LSB+:3];
  wire [7:0] dr_gen = lp_dr_q[DR_GEN_LSB+:8];
  wire dr_bit_sync = lp_dr_q[DR_CFG_LSB+CFG_BIT_SYNC];
  wire [7:0] dr_lp_field = lp_dr_q[DR_SEC_LSB+SEC_PILOT_LEN_LSB+:8];
  wire [7:0] dr_ld_field = lp_dr_q[DR_SEC_LSB+SEC_DATA_LEN_LSB+:8];
  wire [5:0] dr_entry = lp_dr_q[DR_SEC_LSB+SEC_PILOT_IDX_LSB+:6];
  wire [7:0] dr_lp = (dr_lp_field == 8'd0 || dr_lp_field > 8'd128) ? 8'd128 : dr_lp_field;
  wire [7:0] dr_ld = (dr_ld_field == 8'd0 || dr_ld_field > 8'd128) ? 8'd128 : dr_ld_field;
  wire dr_psync = !(dr_bit_sync && dr_lp == 8'd1);

  wire [31:0] pilot_prompt_i = lp_dr_q[DR_ACC_LSB+ACC_PILOT_PROMPT*64+:32];
  wire [31:0] pilot_prompt_q = lp_dr_q[DR_ACC_LSB+ACC_PILOT_PROMPT*64+32+:32];
  wire [31:0] data_prompt_i = lp_dr_q[DR_ACC_LSB+ACC_DATA_PROMPT*64+:32];
  wire [31:0] data_prompt_q = lp_dr_q[DR_ACC_LSB+ACC_DATA_PROMPT*64+32+:32];

  wire st_valid = lp_vflag_s1[t3[2:0]];
  wire lp_default = dr_pilot && (dr_first || !st_valid);

  // Loop state after defaults, see the debug window table for the layout
  reg [47:0] lp_seed_tag_s4[0:15];
  reg [47:0] lp_seed_s4;
  reg [47:0] lp_seed_s91;
  reg [15:0] lp_pi_s4;
  reg [15:0] lp_pq_s4;
  reg lp_prev_tag_s4[0:7];
  reg lp_prev_s4;
  reg lp_prev_s43;
  reg [1:0] lp_ladder_tag_s4[0:7];
  reg [1:0] lp_ladder_s4;
  reg [1:0] lp_ladder_s43;
  reg lp_spol_tag_s4[0:7];
  reg lp_spol_s4;
  reg lp_spol_s43;
  reg [6:0] lp_spoff_tag_s4[0:7];
  reg [6:0] lp_spoff_s4;
  reg [6:0] lp_spoff_s43;
  reg [6:0] lp_sdoff_tag_s4[0:7];
  reg [6:0] lp_sdoff_s4;
  reg [6:0] lp_sdoff_s43;
  reg [7:0] lp_count_tag_s4[0:7];
  reg [7:0] lp_count_s4;
  reg [7:0] lp_count_s43;
  reg [7:0] lp_fill_tag_s4[0:7];
  reg [7:0] lp_fill_s4;
  reg [7:0] lp_fill_s43;
  reg [127:0] lp_hp_tag_s4[0:7];
  reg [127:0] lp_hp_s4;
  reg [127:0] lp_hp_s43;
  reg [127:0] lp_hd_tag_s4[0:7];
  reg [127:0] lp_hd_s4;
  reg [127:0] lp_hd_s43;

  // Dump fields kept for later cycles
  reg lp_pilot_tag_s4[0:15];
  reg lp_pilot_s4;
  reg lp_pilot_s43;
  reg lp_pilot_s91;
  reg lp_ddone_tag_s4[0:15];
  reg lp_ddone_s4;
  reg lp_ddone_s91;
  reg lp_dfull_tag_s4[0:15];
  reg lp_dfull_s4;
  reg lp_dfull_s91;
  reg lp_four_tag_s4[0:7];
  reg lp_four_s4;
  reg lp_four_s36;
  reg lp_wipe_tag_s4[0:7];
  reg lp_wipe_s4;
  reg lp_wipe_s43;
  reg lp_long_tag_s4[0:7];
  reg lp_long_s4;
  reg lp_long_s43;
  reg lp_pol_tag_s4[0:7];
  reg lp_pol_s4;
  reg lp_pol_s43;
  reg [6:0] lp_poff_tag_s4[0:15];
  reg [6:0] lp_poff_s4;
  reg [6:0] lp_poff_s43;
  reg [6:0] lp_poff_s91;
  reg [6:0] lp_doff_tag_s4[0:15];
  reg [6:0] lp_doff_s4;
  reg [6:0] lp_doff_s43;
  reg [6:0] lp_doff_s91;
  reg [6:0] lp_ppos_tag_s4[0:15];
  reg [6:0] lp_ppos_s4;
  reg [6:0] lp_ppos_s91;
  reg [6:0] lp_dpos_tag_s4[0:15];
  reg [6:0] lp_dpos_s4;
  reg [6:0] lp_dpos_s91;
  reg [7:0] lp_gen_tag_s4[0:15];
  reg [7:0] lp_gen_s4;
  reg [7:0] lp_gen_s43;
  reg [7:0] lp_gen_s91;
  reg [2:0] lp_prof_tag_s4[0:15];
  reg [2:0] lp_prof_s4;
  reg [2:0] lp_prof_s91;
  reg lp_bit_sync_tag_s4[0:15];
  reg lp_bit_sync_s4;
  reg lp_bit_sync_s91;
  reg [7:0] lp_lp_tag_s4[0:15];
  reg [7:0] lp_lp_s4;
  // The state word keeps seven bits of each length, with 0 for 128
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] lp_lp_s91;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [7:0] lp_ld_len_tag_s4[0:15];
  reg [7:0] lp_ld_len_s4;
  // As above
  /* verilator lint_off UNUSEDSIGNAL */
  reg [7:0] lp_ld_len_s91;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [5:0] lp_entry_tag_s4[0:15];
  reg [5:0] lp_entry_s4;
  reg [5:0] lp_entry_s91;
  reg lp_sign_p_tag_s4[0:7];
  reg lp_sign_p_s4;
  reg lp_sign_p_s43;
  reg lp_sign_d_tag_s4[0:7];
  reg lp_sign_d_s4;
  reg lp_sign_d_s43;
  reg [127:0] lp_sym_tag_s4[0:15];
  reg [127:0] lp_sym_s4;
  reg [127:0] lp_sym_s91;
  reg [447:256] lp_pf_tag_s4[0:7];
  reg [447:256] lp_pf_s4;
  // Fetch of whole profile words; synthesis trims the fields left unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [447:256] lp_pf_s42;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [4:0] dr_len_long = (dr_plen == 5'd0) ? 5'd1 : (dr_plen > 5'd20) ? 5'd20 : dr_plen;

  always @(posedge clk) begin
    if (pv[3]) begin
      lp_seed_s4 <= lp_default ? dr_carr_rate : lp_st_q[192+:48];
      lp_pi_s4 <= lp_st_q[384+:16];
      lp_pq_s4 <= lp_st_q[400+:16];
      lp_prev_s4 <= lp_default ? 1'b0 : lp_st_q[418];
      lp_ladder_s4 <= lp_default ? (dr_warm ? dr_warm_ladder : LADDER_PULL_IN) :
          (st_valid ? lp_st_q[416+:2] : LADDER_PULL_IN);
      lp_spol_s4 <= lp_default ? (dr_warm && dr_pol) : lp_st_q[419];
      lp_spoff_s4 <= lp_default ? dr_poff : lp_st_q[420+:7];
      lp_sdoff_s4 <= lp_default ? dr_doff : lp_st_q[427+:7];
      lp_count_s4 <= lp_default ? 8'd0 : lp_st_q[434+:8];
      lp_fill_s4 <= lp_default ? 8'd0 : lp_st_q[448+:8];
      lp_hp_s4 <= lp_default ? 128'd0 : lp_st_q[512+:128];
      lp_hd_s4 <= lp_default ? 128'd0 : lp_st_q[640+:128];

      lp_pilot_s4 <= dr_pilot;
      lp_ddone_s4 <= dr_data_done;
      lp_dfull_s4 <= dr_data_full;
      lp_four_s4 <= dr_wipe && dr_psync;
      lp_wipe_s4 <= dr_wipe;
      lp_long_s4 <= dr_long;
      lp_pol_s4 <= dr_pol;
      lp_poff_s4 <= dr_poff;
      lp_doff_s4 <= dr_doff;
      lp_ppos_s4 <= dr_ppos;
      lp_dpos_s4 <= dr_dpos;
      lp_gen_s4 <= dr_gen;
      lp_prof_s4 <= dr_prof;
      lp_bit_sync_s4 <= dr_bit_sync;
      lp_lp_s4 <= dr_lp;
      lp_ld_len_s4 <= dr_ld;
      lp_entry_s4 <= dr_entry;
      lp_sign_p_s4 <= lp_dr_q[DR_ACC_LSB+ACC_PILOT_PROMPT*64+31];
      lp_sign_d_s4 <= lp_dr_q[DR_ACC_LSB+ACC_DATA_PROMPT*64+31];
      lp_sym_s4 <= {
        data_prompt_q,
        data_prompt_i,
        REC_TYPE_SYMBOL,
        dr_pol,
        lp_dr_q[DR_SAT_LSB+ACC_DATA_PROMPT],
        lp_ch_s1[t3],
        lp_dr_q[DR_SAMPLE_LSB+:48]
      };
      lp_pf_s4 <= dp_prof_words[447:256];
    end
  end

  assign dp_prof_sel = dr_prof;

  // ---------------------------------------------------------------------
  // CORDIC feed: prompt (3), early (4), late (5), frequency (9)

  wire [ 2:0] early_raw = lp_pf_s4[256+:3];
  wire [ 2:0] late_raw = lp_pf_s4[260+:3];
  wire [ 2:0] early_tap = (early_raw > 3'd4) ? 3'd4 : early_raw;
  wire [ 2:0] late_tap = (late_raw > 3'd4) ? 3'd4 : late_raw;

  reg  [31:0] tap_early_i;
  reg  [31:0] tap_early_q;
  reg  [31:0] tap_late_i;
  reg  [31:0] tap_late_q;
  always @(*) begin
    tap_early_i = lp_dr_q[DR_ACC_LSB+early_tap*64+:32];
    tap_early_q = lp_dr_q[DR_ACC_LSB+early_tap*64+32+:32];
    tap_late_i  = lp_dr_q[DR_ACC_LSB+late_tap*64+:32];
    tap_late_q  = lp_dr_q[DR_ACC_LSB+late_tap*64+32+:32];
  end

  reg [31:0] lp_dot_s9;
  reg [31:0] lp_cross_s9;

  reg cordic_in_valid;
  reg [31:0] cordic_in_x;
  reg [31:0] cordic_in_y;
  always @(*) begin
    cordic_in_valid = 1'b0;
    cordic_in_x = 32'd0;
    cordic_in_y = 32'd0;
    if (pv[3]) begin
      cordic_in_valid = 1'b1;
      cordic_in_x = $signed(pilot_prompt_i) >>> 2;
      cordic_in_y = $signed(pilot_prompt_q) >>> 2;
    end else if (pv[4]) begin
      cordic_in_valid = 1'b1;
      cordic_in_x = $signed(tap_early_i) >>> 2;
      cordic_in_y = $signed(tap_early_q) >>> 2;
    end else if (pv[5]) begin
      cordic_in_valid = 1'b1;
      cordic_in_x = $signed(tap_late_i) >>> 2;
      cordic_in_y = $signed(tap_late_q) >>> 2;
    end else if (pv[9]) begin
      cordic_in_valid = 1'b1;
      cordic_in_x = $signed(lp_dot_s9) >>> 2;
      cordic_in_y = $signed(lp_cross_s9) >>> 2;
    end
  end

  // The datapath counts the CORDIC latency itself and keeps the top 16 bits of
  // every angle, so the valid flag and the low angle bits stay unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire cordic_out_valid;
  wire [31:0] cordic_out_ang;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [31:0] cordic_out_mag;

  jnd_cordic u_cordic (
      .clk             (clk),
      .rst_n           (rst_n),
      .cordic_in_valid (cordic_in_valid),
      .cordic_in_x     (cordic_in_x),
      .cordic_in_y     (cordic_in_y),
      .cordic_out_valid(cordic_out_valid),
      .cordic_out_mag  (cordic_out_mag),
      .cordic_out_ang  (cordic_out_ang)
  );

  // ---------------------------------------------------------------------
  // Cycles 4 to 8: 16-bit prompt, cross and dot products
  reg [15:0] lp_i16_tag_s6[0:15];
  reg [15:0] lp_i16_s5;
  reg [15:0] lp_i16_s6;
  reg [15:0] lp_i16_s91;
  reg [15:0] lp_q16_tag_s6[0:15];
  reg [15:0] lp_q16_s5;
  reg [15:0] lp_q16_s6;
  reg [15:0] lp_q16_s91;
  reg [79:0] lp_pi_i_nib_s6;
  reg [79:0] lp_pq_q_nib_s6;
  reg [79:0] lp_pi_q_nib_s6;
  reg [79:0] lp_pq_i_nib_s6;
  reg [23:0] lp_pi_i_lo_s7;
  reg [23:0] lp_pi_i_hi_s7;
  reg [23:0] lp_pq_q_lo_s7;
  reg [23:0] lp_pq_q_hi_s7;
  reg [23:0] lp_pi_q_lo_s7;
  reg [23:0] lp_pi_q_hi_s7;
  reg [23:0] lp_pq_i_lo_s7;
  reg [23:0] lp_pq_i_hi_s7;
  reg [31:0] lp_pi_i_s8;
  reg [31:0] lp_pq_q_s8;
  reg [31:0] lp_pi_q_s8;
  reg [31:0] lp_pq_i_s8;

  wire [3:0] prompt_shift = lp_pf_s4[264+:4];
  wire [15:0] i16_sat = sat_shift16(pilot_prompt_i, prompt_shift);
  wire [15:0] q16_sat = sat_shift16(pilot_prompt_q, prompt_shift);

  always @(posedge clk) begin
    if (pv[4]) begin
      lp_i16_s5 <= i16_sat;
      lp_q16_s5 <= q16_sat;
    end
    if (pv[5]) begin
      lp_pi_i_nib_s6 <= part_nibbles(lp_pi_s4, lp_i16_s5);
      lp_pq_q_nib_s6 <= part_nibbles(lp_pq_s4, lp_q16_s5);
      lp_pi_q_nib_s6 <= part_nibbles(lp_pi_s4, lp_q16_s5);
      lp_pq_i_nib_s6 <= part_nibbles(lp_pq_s4, lp_i16_s5);
      // Copies for the write-back, which keep the array off the product operands
      lp_i16_s6 <= lp_i16_s5;
      lp_q16_s6 <= lp_q16_s5;
    end
    if (pv[6]) begin
      lp_pi_i_lo_s7 <= nibble_sum(lp_pi_i_nib_s6[39:0]);
      lp_pi_i_hi_s7 <= nibble_sum(lp_pi_i_nib_s6[79:40]);
      lp_pq_q_lo_s7 <= nibble_sum(lp_pq_q_nib_s6[39:0]);
      lp_pq_q_hi_s7 <= nibble_sum(lp_pq_q_nib_s6[79:40]);
      lp_pi_q_lo_s7 <= nibble_sum(lp_pi_q_nib_s6[39:0]);
      lp_pi_q_hi_s7 <= nibble_sum(lp_pi_q_nib_s6[79:40]);
      lp_pq_i_lo_s7 <= nibble_sum(lp_pq_i_nib_s6[39:0]);
      lp_pq_i_hi_s7 <= nibble_sum(lp_pq_i_nib_s6[79:40]);
    end
    if (pv[7]) begin
      lp_pi_i_s8 <= part_sum(lp_pi_i_lo_s7, lp_pi_i_hi_s7);
      lp_pq_q_s8 <= part_sum(lp_pq_q_lo_s7, lp_pq_q_hi_s7);
      lp_pi_q_s8 <= part_sum(lp_pi_q_lo_s7, lp_pi_q_hi_s7);
      lp_pq_i_s8 <= part_sum(lp_pq_i_lo_s7, lp_pq_i_hi_s7);
    end
    if (pv[8]) begin
      lp_dot_s9   <= lp_pi_i_s8 + lp_pq_q_s8;
      lp_cross_s9 <= lp_pi_q_s8 - lp_pq_i_s8;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 36 to 42: discriminators

  reg [31:0] lp_mage_s38;
  reg [31:0] lp_magl_s39;
  reg [31:0] lp_num_s40;
  reg [31:0] lp_den_s40;
  reg lp_fll_ind_s43;
  reg lp_fll_run_tag_s8[0:7];
  reg lp_fll_run_s8;
  reg lp_fll_run_s42;

  wire [15:0] angle16 = cordic_out_ang[31:16];
  wire [15:0] ep_angle = lp_four_s36 ? angle16 : fold_angle(angle16);
  wire signed [15:0] ef16 = lp_fll_run_s42 ? fold_angle(angle16) : 16'd0;
  wire [15:0] fll_thr16 = lp_pf_s42[320+:16];
  always @(posedge clk) begin
    if (pv[7]) begin
      lp_fll_run_s8 <= lp_pilot_s4 && (lp_ladder_s4 == LADDER_PULL_IN) && lp_prev_s4;
    end
    if (pv[37]) begin
      lp_mage_s38 <= cordic_out_mag;
    end
    if (pv[38]) begin
      lp_magl_s39 <= cordic_out_mag;
    end
    if (pv[39]) begin
      lp_num_s40 <= lp_magl_s39 - lp_mage_s38;
      lp_den_s40 <= lp_magl_s39 + lp_mage_s38;
    end
    if (pv[42]) begin
      lp_fll_ind_s43 <= lp_fll_run_s42 && ($signed({ef16[15], ef16}) < $signed({1'b0, fll_thr16}))
          && ($signed({ef16[15], ef16}) > -$signed({1'b0, fll_thr16}));
    end
  end

  // Fixed divider latency, as for the CORDIC
  /* verilator lint_off UNUSEDSIGNAL */
  wire div_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] div_out_quot;

  jnd_divider u_divider (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_in_valid (pv[40]),
      .div_in_num   (lp_num_s40),
      .div_in_den   (lp_den_s40),
      .div_out_valid(div_out_valid),
      .div_out_quot (div_out_quot)
  );

  // ---------------------------------------------------------------------
  // Lock statistics and loop filters
  wire [DEPTH*4-1:0] tag_flat;
  genvar flat_index;
  generate
    for (flat_index = 0; flat_index < DEPTH; flat_index = flat_index + 1) begin : g_flat
      assign tag_flat[flat_index*4+:4] = ltag_d[flat_index];
    end
  endgenerate

  wire [63:0] state_f1 = lp_default ? 64'd0 : lp_st_q[0+:64];
  wire [63:0] state_f2 = lp_default ? {{16{dr_carr_rate[47]}}, dr_carr_rate} << 16 : lp_st_q[64+:64];
  wire [63:0] state_c = lp_default ? {16'd0, dr_code_rate, 16'd0} : lp_st_q[128+:64];
  wire [47:0] state_seed = lp_default ? dr_carr_rate : lp_st_q[192+:48];
  wire [31:0] state_ld = lp_default ? 32'd0 : lp_st_q[256+:32];
  wire [31:0] state_lp = lp_default ? 32'd0 : lp_st_q[288+:32];
  wire [31:0] state_ca = lp_default ? 32'd0 : lp_st_q[320+:32];
  wire [31:0] state_cw = lp_default ? 32'd0 : lp_st_q[352+:32];

  wire lock_pll_ind;
  wire [7:0] lock_cn0;
  wire [31:0] lock_ld_next;
  wire [31:0] lock_lp_next;
  wire [31:0] lock_ca_next;
  wire [31:0] lock_cw_next;

  jnd_loop_lock u_lock (
      .clk          (clk),
      .pv           (pv),
      .tag_flat     (tag_flat),
      .lock_ld      (state_ld),
      .lock_lp      (state_lp),
      .lock_ca      (state_ca),
      .lock_cw      (state_cw),
      .lock_pll_word(dp_prof_words[9*32+:32]),
      .lock_cn0_word(dp_prof_words[13*32+:32]),
      .lock_len     (dr_long ? dr_len_long : 5'd1),
      .lock_i16     (lp_i16_s5),
      .lock_q16     (lp_q16_s5),
      .lock_pll_ind (lock_pll_ind),
      .lock_cn0     (lock_cn0),
      .lock_ld_next (lock_ld_next),
      .lock_lp_next (lock_lp_next),
      .lock_ca_next (lock_ca_next),
      .lock_cw_next (lock_cw_next)
  );

  wire [47:0] flt_carr_out;
  wire [31:0] flt_code_out;
  wire [63:0] flt_f1_next;
  wire [63:0] flt_f2_next;
  wire [63:0] flt_c_next;

  jnd_loop_filter u_filter (
      .clk         (clk),
      .pv          (pv),
      .tag_flat    (tag_flat),
      .flt_f1      (state_f1),
      .flt_f2      (state_f2),
      .flt_c       (state_c),
      .flt_seed    (state_seed),
      .flt_gains   (dp_prof_words[255:0]),
      .flt_ep16    (ep_angle),
      .flt_ef16    (ef16),
      .flt_ec      (div_out_quot),
      .flt_carr_out(flt_carr_out),
      .flt_code_out(flt_code_out),
      .flt_f1_next (flt_f1_next),
      .flt_f2_next (flt_f2_next),
      .flt_c_next  (flt_c_next)
  );

  // ---------------------------------------------------------------------
  // Cycle 43: tracking ladder, histories and sync
  reg [1:0] lp_ladder_tag_s44[0:7];
  reg [1:0] lp_ladder_s44;
  reg [1:0] lp_ladder_s91;
  reg [7:0] lp_count_tag_s44[0:7];
  reg [7:0] lp_count_s44;
  reg [7:0] lp_count_s91;
  reg [7:0] lp_fill_tag_s44[0:7];
  reg [7:0] lp_fill_s44;
  reg [7:0] lp_fill_s91;
  reg [127:0] lp_hp_tag_s44[0:7];
  reg [127:0] lp_hp_s44;
  reg [127:0] lp_hp_s91;
  reg [127:0] lp_hd_tag_s44[0:7];
  reg [127:0] lp_hd_s44;
  reg [127:0] lp_hd_s91;
  reg lp_prev_tag_s44[0:7];
  reg lp_prev_s44;
  reg lp_prev_s91;
  reg lp_spol_tag_s44[0:7];
  reg lp_spol_s44;
  reg lp_spol_s91;
  reg [6:0] lp_spoff_tag_s44[0:7];
  reg [6:0] lp_spoff_s44;
  reg [6:0] lp_spoff_s91;
  reg [6:0] lp_sdoff_tag_s44[0:7];
  reg [6:0] lp_sdoff_s44;
  reg [6:0] lp_sdoff_s91;
  reg lp_loss_tag_s44[0:7];
  reg lp_loss_s44;
  reg lp_loss_s91;
  reg lp_launch_tag_s44[0:7];
  reg lp_launch_s44;
  reg lp_launch_s91;
  reg [15:0] lp_status_tag_s44[0:7];
  reg [15:0] lp_status_s44;
  reg [15:0] lp_status_s91;
  reg [15:0] lp_stage_tag_s44[0:7];
  reg [15:0] lp_stage_s44;
  reg [15:0] lp_stage_s91;

  wire [7:0] lock_count_raw = lp_pf_s42[352+:8];
  wire [7:0] loss_count_raw = lp_pf_s42[360+:8];
  wire [7:0] lock_count = (lock_count_raw == 8'd0) ? 8'd1 : lock_count_raw;
  wire [7:0] loss_count = (loss_count_raw == 8'd0) ? 8'd1 : loss_count_raw;

  reg [1:0] nx_ladder;
  reg [7:0] nx_count;
  reg [7:0] nx_fill;
  reg [127:0] nx_hp;
  reg [127:0] nx_hd;
  reg nx_prev;
  reg nx_spol;
  reg [6:0] nx_spoff;
  reg [6:0] nx_sdoff;
  reg nx_loss;
  reg nx_launch;
  reg [7:0] count_up;
  reg pll_ind;
  reg sync_ready;
  reg nx_synced;
  reg [6:0] req_poff;
  reg [6:0] req_doff;
  reg req_pol;
  reg req_stage_valid;

  always @(*) begin
    pll_ind    = lock_pll_ind;
    nx_ladder  = lp_ladder_s43;
    nx_count   = lp_count_s43;
    nx_fill    = lp_fill_s43;
    nx_hp      = lp_hp_s43;
    nx_hd      = lp_hd_s43;
    nx_prev    = lp_prev_s43;
    nx_spol    = lp_spol_s43;
    nx_spoff   = lp_spoff_s43;
    nx_sdoff   = lp_sdoff_s43;
    nx_loss    = 1'b0;
    nx_launch  = 1'b0;
    count_up   = (lp_count_s43 == 8'd255) ? 8'd255 : lp_count_s43 + 8'd1;
    sync_ready = sync_look_done && sync_look_found && (sync_look_gen == lp_gen_s43);

    if (lp_pilot_s43) begin
      nx_prev = 1'b1;
      if (lp_ladder_s43 == LADDER_PULL_IN) begin
        nx_count = pll_ind ? count_up : 8'd0;
        if (nx_count >= lock_count) begin
          nx_ladder = LADDER_PHASE_LOCK;
          nx_count  = 8'd0;
          nx_fill   = 8'd0;
          nx_hp     = 128'd0;
          nx_hd     = 128'd0;
        end
      end else begin
        nx_count = pll_ind ? 8'd0 : count_up;
        if (nx_count >= loss_count) begin
          nx_ladder = LADDER_PULL_IN;
          nx_count  = 8'd0;
          nx_fill   = 8'd0;
          nx_hp     = 128'd0;
          nx_hd     = 128'd0;
          nx_prev   = 1'b0;
          nx_spol   = 1'b0;
          nx_loss   = 1'b1;
        end else if (lp_ladder_s43 == LADDER_PHASE_LOCK) begin
          if (sync_ready) begin
            nx_ladder = LADDER_SYNC;
            nx_spoff  = sync_look_poff;
            nx_sdoff  = sync_look_doff;
            nx_spol   = sync_look_pol;
          end else begin
            nx_hp     = {lp_hp_s43[126:0], lp_sign_p_s43};
            nx_hd     = {lp_hd_s43[126:0], lp_sign_d_s43};
            nx_fill   = (lp_fill_s43 >= 8'd128) ? 8'd128 : lp_fill_s43 + 8'd1;
            nx_launch = (nx_fill == 8'd128) && !sync_look_busy;
          end
        end else if (lp_ladder_s43 == LADDER_SYNC) begin
          if (lp_wipe_s43 && lp_long_s43) begin
            nx_ladder = LADDER_LOCKED;
          end
        end
      end
    end

    // Requested stage
    nx_synced = nx_ladder[1];
    req_poff = nx_synced ? nx_spoff : lp_poff_s43;
    req_doff = nx_synced ? nx_sdoff : lp_doff_s43;
    req_pol = nx_synced ? nx_spol : 1'b0;
    req_stage_valid = (req_poff != lp_poff_s43) || (req_doff != lp_doff_s43) ||
        (req_pol != lp_pol_s43) || (nx_synced != lp_wipe_s43) ||
        (nx_synced != lp_long_s43);
  end

  assign dp_sync_ch = lp_ch_s1[t43];

  always @(posedge clk) begin
    if (pv[43]) begin
      lp_ladder_s44 <= nx_ladder;
      lp_count_s44 <= nx_count;
      lp_fill_s44 <= nx_fill;
      lp_hp_s44 <= nx_hp;
      lp_hd_s44 <= nx_hd;
      lp_prev_s44 <= nx_prev;
      lp_spol_s44 <= nx_spol;
      lp_spoff_s44 <= nx_spoff;
      lp_sdoff_s44 <= nx_sdoff;
      lp_loss_s44 <= nx_loss;
      lp_launch_s44 <= nx_launch;
      lp_status_s44 <= {
        lock_cn0, nx_synced, nx_synced, nx_synced, req_pol, lp_fll_ind_s43, pll_ind, nx_ladder
      };
      lp_stage_s44 <= {req_stage_valid, req_poff, req_doff, req_pol};
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 91: update, symbol, state write and events
  reg upd_valid_q;
  reg [UP_WIDTH-1:0] upd_data_q;
  reg sym_valid_q;
  reg [127:0] sym_data_q;
  reg wr_valid_q;
  reg [5:0] wr_ch_q;
  reg [767:0] wr_data_q;
  reg loss_q;
  reg launch_q;
  reg clear_q;
  reg [5:0] event_ch_q;

  wire [15:0] out_stage = lp_stage_s91;
  reg [UP_WIDTH-1:0] upd_next;
  always @(*) begin
    upd_next = {UP_WIDTH{1'b0}};
    upd_next[UP_CHANNEL_LSB+:CHANNEL_W] = lp_ch_s1[t91];
    upd_next[UP_GEN_LSB+:GEN_W] = lp_gen_s91;
    upd_next[UP_CARR_RATE_LSB+:CARR_RATE_W] = flt_carr_out;
    upd_next[UP_CODE_RATE_LSB+:CODE_RATE_W] = flt_code_out;
    upd_next[UP_STATUS_LSB+:STATUS_W] = lp_status_s91;
    upd_next[UP_STAGE_VALID] = out_stage[15];
    upd_next[UP_PILOT_OFF_LSB+:SEC_POS_W] = out_stage[14:8];
    upd_next[UP_DATA_OFF_LSB+:SEC_POS_W] = out_stage[7:1];
    upd_next[UP_POLARITY] = out_stage[0];
    upd_next[UP_WIPE] = lp_ladder_s91[1];
    upd_next[UP_LONG] = lp_ladder_s91[1];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_valid_q <= 1'b0;
      sym_valid_q <= 1'b0;
      wr_valid_q  <= 1'b0;
      loss_q      <= 1'b0;
      launch_q    <= 1'b0;
      clear_q     <= 1'b0;
    end else begin
      upd_valid_q <= pv[91] && lp_pilot_s91;
      sym_valid_q <= pv[91] && lp_ddone_s91 && lp_dfull_s91 && (lp_ladder_s91 == LADDER_LOCKED);
      wr_valid_q <= pv[91] && lp_pilot_s91;
      loss_q <= pv[91] && lp_loss_s91;
      launch_q <= pv[91] && lp_launch_s91;
      clear_q <= pv[91] && lp_pilot_s91;
    end
  end

  always @(posedge clk) begin
    if (pv[91]) begin
      upd_data_q <= upd_next;
      sym_data_q <= lp_sym_s91;
      wr_ch_q <= lp_ch_s1[t91];
      event_ch_q <= lp_ch_s1[t91];
      wr_data_q <= {
        lp_hd_s91,
        lp_hp_s91,
        2'd0,
        lp_prof_s91,
        lp_poff_s91,
        lp_entry_s91,
        lp_ld_len_s91[6:0],
        lp_lp_s91[6:0],
        1'b0,
        lp_bit_sync_s91,
        lp_dpos_s91,
        lp_ppos_s91,
        lp_gen_s91,
        lp_fill_s91,
        6'd0,
        lp_count_s91,
        lp_sdoff_s91,
        lp_spoff_s91,
        lp_spol_s91,
        lp_prev_s91,
        lp_ladder_s91,
        lp_q16_s91,
        lp_i16_s91,
        lock_cw_next,
        lock_ca_next,
        lock_lp_next,
        lock_ld_next,
        9'd0,
        lp_doff_s91,
        lp_seed_s91,
        flt_c_next,
        flt_f2_next,
        flt_f1_next
      };
    end
  end

  assign upd_valid         = upd_valid_q;
  assign upd_data          = upd_data_q;
  assign sym_valid         = sym_valid_q;
  assign sym_data          = sym_data_q;
  assign dp_wr_valid       = wr_valid_q;
  assign dp_wr_ch          = wr_ch_q;
  assign dp_wr_data        = wr_data_q;
  assign loop_lock_loss    = loss_q;
  assign loop_lock_loss_ch = event_ch_q;
  assign dp_sync_launch    = launch_q;
  assign dp_sync_clear     = clear_q;
  assign dp_sync_launch_ch = event_ch_q;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (pv[4]) begin
      lp_seed_tag_s4[ltag_d[4]] <= lp_seed_s4;
    end
    if (pv[90]) begin
      lp_seed_s91 <= lp_seed_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_prev_tag_s4[tag_d[4]] <= lp_prev_s4;
    end
    if (pv[42]) begin
      lp_prev_s43 <= lp_prev_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_ladder_tag_s4[tag_d[4]] <= lp_ladder_s4;
    end
    if (pv[42]) begin
      lp_ladder_s43 <= lp_ladder_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_spol_tag_s4[tag_d[4]] <= lp_spol_s4;
    end
    if (pv[42]) begin
      lp_spol_s43 <= lp_spol_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_spoff_tag_s4[tag_d[4]] <= lp_spoff_s4;
    end
    if (pv[42]) begin
      lp_spoff_s43 <= lp_spoff_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_sdoff_tag_s4[tag_d[4]] <= lp_sdoff_s4;
    end
    if (pv[42]) begin
      lp_sdoff_s43 <= lp_sdoff_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_count_tag_s4[tag_d[4]] <= lp_count_s4;
    end
    if (pv[42]) begin
      lp_count_s43 <= lp_count_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_fill_tag_s4[tag_d[4]] <= lp_fill_s4;
    end
    if (pv[42]) begin
      lp_fill_s43 <= lp_fill_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_hp_tag_s4[tag_d[4]] <= lp_hp_s4;
    end
    if (pv[42]) begin
      lp_hp_s43 <= lp_hp_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_hd_tag_s4[tag_d[4]] <= lp_hd_s4;
    end
    if (pv[42]) begin
      lp_hd_s43 <= lp_hd_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_pilot_tag_s4[ltag_d[4]] <= lp_pilot_s4;
    end
    if (pv[42]) begin
      lp_pilot_s43 <= lp_pilot_tag_s4[ltag_d[42]];
    end
    if (pv[90]) begin
      lp_pilot_s91 <= lp_pilot_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_ddone_tag_s4[ltag_d[4]] <= lp_ddone_s4;
    end
    if (pv[90]) begin
      lp_ddone_s91 <= lp_ddone_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_dfull_tag_s4[ltag_d[4]] <= lp_dfull_s4;
    end
    if (pv[90]) begin
      lp_dfull_s91 <= lp_dfull_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_four_tag_s4[tag_d[4]] <= lp_four_s4;
    end
    if (pv[35]) begin
      lp_four_s36 <= lp_four_tag_s4[tag_d[35]];
    end
    if (pv[4]) begin
      lp_wipe_tag_s4[tag_d[4]] <= lp_wipe_s4;
    end
    if (pv[42]) begin
      lp_wipe_s43 <= lp_wipe_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_long_tag_s4[tag_d[4]] <= lp_long_s4;
    end
    if (pv[42]) begin
      lp_long_s43 <= lp_long_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_pol_tag_s4[tag_d[4]] <= lp_pol_s4;
    end
    if (pv[42]) begin
      lp_pol_s43 <= lp_pol_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_poff_tag_s4[ltag_d[4]] <= lp_poff_s4;
    end
    if (pv[42]) begin
      lp_poff_s43 <= lp_poff_tag_s4[ltag_d[42]];
    end
    if (pv[90]) begin
      lp_poff_s91 <= lp_poff_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_doff_tag_s4[ltag_d[4]] <= lp_doff_s4;
    end
    if (pv[42]) begin
      lp_doff_s43 <= lp_doff_tag_s4[ltag_d[42]];
    end
    if (pv[90]) begin
      lp_doff_s91 <= lp_doff_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_ppos_tag_s4[ltag_d[4]] <= lp_ppos_s4;
    end
    if (pv[90]) begin
      lp_ppos_s91 <= lp_ppos_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_dpos_tag_s4[ltag_d[4]] <= lp_dpos_s4;
    end
    if (pv[90]) begin
      lp_dpos_s91 <= lp_dpos_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_gen_tag_s4[ltag_d[4]] <= lp_gen_s4;
    end
    if (pv[42]) begin
      lp_gen_s43 <= lp_gen_tag_s4[ltag_d[42]];
    end
    if (pv[90]) begin
      lp_gen_s91 <= lp_gen_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_prof_tag_s4[ltag_d[4]] <= lp_prof_s4;
    end
    if (pv[90]) begin
      lp_prof_s91 <= lp_prof_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_bit_sync_tag_s4[ltag_d[4]] <= lp_bit_sync_s4;
    end
    if (pv[90]) begin
      lp_bit_sync_s91 <= lp_bit_sync_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_lp_tag_s4[ltag_d[4]] <= lp_lp_s4;
    end
    if (pv[90]) begin
      lp_lp_s91 <= lp_lp_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_ld_len_tag_s4[ltag_d[4]] <= lp_ld_len_s4;
    end
    if (pv[90]) begin
      lp_ld_len_s91 <= lp_ld_len_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_entry_tag_s4[ltag_d[4]] <= lp_entry_s4;
    end
    if (pv[90]) begin
      lp_entry_s91 <= lp_entry_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_sign_p_tag_s4[tag_d[4]] <= lp_sign_p_s4;
    end
    if (pv[42]) begin
      lp_sign_p_s43 <= lp_sign_p_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_sign_d_tag_s4[tag_d[4]] <= lp_sign_d_s4;
    end
    if (pv[42]) begin
      lp_sign_d_s43 <= lp_sign_d_tag_s4[tag_d[42]];
    end
    if (pv[4]) begin
      lp_sym_tag_s4[ltag_d[4]] <= lp_sym_s4;
    end
    if (pv[90]) begin
      lp_sym_s91 <= lp_sym_tag_s4[ltag_d[90]];
    end
    if (pv[4]) begin
      lp_pf_tag_s4[tag_d[4]] <= lp_pf_s4;
    end
    if (pv[41]) begin
      lp_pf_s42 <= lp_pf_tag_s4[tag_d[41]];
    end
    if (pv[6]) begin
      lp_i16_tag_s6[ltag_d[6]] <= lp_i16_s6;
    end
    if (pv[90]) begin
      lp_i16_s91 <= lp_i16_tag_s6[ltag_d[90]];
    end
    if (pv[6]) begin
      lp_q16_tag_s6[ltag_d[6]] <= lp_q16_s6;
    end
    if (pv[90]) begin
      lp_q16_s91 <= lp_q16_tag_s6[ltag_d[90]];
    end
    if (pv[8]) begin
      lp_fll_run_tag_s8[tag_d[8]] <= lp_fll_run_s8;
    end
    if (pv[41]) begin
      lp_fll_run_s42 <= lp_fll_run_tag_s8[tag_d[41]];
    end
    if (pv[44]) begin
      lp_ladder_tag_s44[tag_d[44]] <= lp_ladder_s44;
    end
    if (pv[90]) begin
      lp_ladder_s91 <= lp_ladder_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_count_tag_s44[tag_d[44]] <= lp_count_s44;
    end
    if (pv[90]) begin
      lp_count_s91 <= lp_count_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_fill_tag_s44[tag_d[44]] <= lp_fill_s44;
    end
    if (pv[90]) begin
      lp_fill_s91 <= lp_fill_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_hp_tag_s44[tag_d[44]] <= lp_hp_s44;
    end
    if (pv[90]) begin
      lp_hp_s91 <= lp_hp_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_hd_tag_s44[tag_d[44]] <= lp_hd_s44;
    end
    if (pv[90]) begin
      lp_hd_s91 <= lp_hd_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_prev_tag_s44[tag_d[44]] <= lp_prev_s44;
    end
    if (pv[90]) begin
      lp_prev_s91 <= lp_prev_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_spol_tag_s44[tag_d[44]] <= lp_spol_s44;
    end
    if (pv[90]) begin
      lp_spol_s91 <= lp_spol_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_spoff_tag_s44[tag_d[44]] <= lp_spoff_s44;
    end
    if (pv[90]) begin
      lp_spoff_s91 <= lp_spoff_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_sdoff_tag_s44[tag_d[44]] <= lp_sdoff_s44;
    end
    if (pv[90]) begin
      lp_sdoff_s91 <= lp_sdoff_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_loss_tag_s44[tag_d[44]] <= lp_loss_s44;
    end
    if (pv[90]) begin
      lp_loss_s91 <= lp_loss_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_launch_tag_s44[tag_d[44]] <= lp_launch_s44;
    end
    if (pv[90]) begin
      lp_launch_s91 <= lp_launch_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_status_tag_s44[tag_d[44]] <= lp_status_s44;
    end
    if (pv[90]) begin
      lp_status_s91 <= lp_status_tag_s44[tag_d[90]];
    end
    if (pv[44]) begin
      lp_stage_tag_s44[tag_d[44]] <= lp_stage_s44;
    end
    if (pv[90]) begin
      lp_stage_s91 <= lp_stage_tag_s44[tag_d[90]];
    end
  end

endmodule
