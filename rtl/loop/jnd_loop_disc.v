// Discriminators of one issue, cycles 3 to 82 after it. The six CORDIC
// vectors of an issue (pilot prompt, early, late, outer early, outer late and
// the cross-dot vector) share one CORDIC in cycles 3 to 7 and 9, which gives the
// PLL angle in cycle 36, the four tap magnitudes in 37 to 40 and the FLL angle
// in 42. We choose between early-minus-late and double-delta in cycle 46, and
// the chosen ratio goes through the divider from cycle 48.
module jnd_loop_disc (
    input wire clk,
    input wire rst_n,

    // Issue valid and tag of every cycle, of which this unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input wire [ 99:0] disc_valid,
    input wire [399:0] disc_tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */

    // Issue values in cycle 3
    input wire [  447:0] dp_acc_s3,
    input wire [   15:0] dp_pi_s3,
    input wire [   15:0] dp_pq_s3,
    input wire           dp_four_s3,
    input wire [447:256] dp_prof_s3,
    input wire [    1:0] dp_ladder_s3,
    input wire [    7:0] dp_dn_s3,
    input wire           ladder_fll_run_s42,

    output reg  [15:0] disc_i16_s5,
    output reg  [15:0] disc_q16_s5,
    output reg  [15:0] disc_i16_s6,
    output reg  [15:0] disc_q16_s6,
    output wire [15:0] disc_ep16_s36,
    output wire [15:0] disc_ef16_s42,
    output wire [15:0] disc_ec16_s82,
    output reg         disc_dd_sel_s47,
    output reg         disc_fll_ind_s43,
    output wire [15:0] disc_lock_counts_s42
);

  `include "jnd_defs.vh"

  wire [2:0] disc_tag8[0:99];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 100; tag_index = tag_index + 1) begin : g_tag
      assign disc_tag8[tag_index] = disc_tag_flat[tag_index*4+:3];
    end
  endgenerate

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

  // 32-bit sum in two carry-selected halves. The double-delta denominator came
  // within 75 ps of the clock as a plain add, behind the fanout of its operand.
  function [31:0] split_add;
    input [31:0] left;
    input [31:0] right;
    input carry_in;
    reg [16:0] low;
    reg [15:0] high;
    reg [15:0] high_carry;
    begin
      low = {1'b0, left[15:0]} + {1'b0, right[15:0]} + {16'd0, carry_in};
      high = left[31:16] + right[31:16];
      high_carry = left[31:16] + right[31:16] + 16'd1;
      split_add = {low[16] ? high_carry : high, low[15:0]};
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
  // Cycle 3: values of the issue
  reg [15:0] lp_pi_s4;
  reg [15:0] lp_pq_s4;
  reg [1:0] lp_ladder_s4;
  reg [7:0] lp_dn_s4;
  reg lp_four_tag_s4[0:7];
  reg lp_four_s4;
  reg lp_four_s36;
  reg [447:256] lp_pf_tag_s4[0:7];
  reg [447:256] lp_pf_s4;
  // Fetch of whole profile words; synthesis trims the fields left unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [447:256] lp_pf_s42;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (disc_valid[3]) begin
      lp_pi_s4 <= dp_pi_s3;
      lp_pq_s4 <= dp_pq_s3;
      lp_four_s4 <= dp_four_s3;
      lp_pf_s4 <= dp_prof_s3;
      lp_ladder_s4 <= dp_ladder_s3;
      lp_dn_s4 <= dp_dn_s3;
    end
  end

  // ---------------------------------------------------------------------
  // CORDIC feed: prompt (3), early (4), late (5), outer early (6), outer late (7),
  // frequency (9)
  wire [ 31:0] disc_prompt_i_s3 = dp_acc_s3[ACC_PILOT_PROMPT*64+:32];
  wire [ 31:0] disc_prompt_q_s3 = dp_acc_s3[ACC_PILOT_PROMPT*64+32+:32];
  wire [  2:0] disc_early_raw_s4 = lp_pf_s4[256+:3];
  wire [  2:0] disc_late_raw_s4 = lp_pf_s4[260+:3];
  wire [  2:0] disc_early_tap_s4 = (disc_early_raw_s4 > 3'd4) ? 3'd4 : disc_early_raw_s4;
  wire [  2:0] disc_late_tap_s4 = (disc_late_raw_s4 > 3'd4) ? 3'd4 : disc_late_raw_s4;
  wire [  2:0] disc_outer_early_raw = lp_pf_s4[PROF_TAPS*32+TAPS_OUTER_EARLY_LSB+:3];
  wire [  2:0] disc_outer_late_raw = lp_pf_s4[PROF_TAPS*32+TAPS_OUTER_LATE_LSB+:3];
  wire [  2:0] disc_outer_raw = disc_valid[5] ? disc_outer_early_raw : disc_outer_late_raw;
  wire [  2:0] disc_outer_tap = (disc_outer_raw > 3'd4) ? 3'd4 : disc_outer_raw;

  // The taps are limited to 4 above, and the padding to eight accumulators
  // keeps every index of the three-bit tap inside the vector
  wire [511:0] disc_acc_pad_s3 = {64'd0, dp_acc_s3};
  reg  [ 31:0] disc_early_i_s4;
  reg  [ 31:0] disc_early_q_s4;
  reg  [ 31:0] disc_late_i_s4;
  reg  [ 31:0] disc_late_q_s4;
  always @(*) begin
    disc_early_i_s4 = disc_acc_pad_s3[disc_early_tap_s4*64+:32];
    disc_early_q_s4 = disc_acc_pad_s3[disc_early_tap_s4*64+32+:32];
    disc_late_i_s4  = disc_acc_pad_s3[disc_late_tap_s4*64+:32];
    disc_late_q_s4  = disc_acc_pad_s3[disc_late_tap_s4*64+32+:32];
  end

  // One register pair holds the outer early vector in cycle 6 and the outer
  // late one in cycle 7, so the CORDIC feed gains one input rather than two
  reg [31:0] disc_outer_i_q;
  reg [31:0] disc_outer_q_q;
  always @(posedge clk) begin
    if (disc_valid[5] || disc_valid[6]) begin
      disc_outer_i_q <= disc_acc_pad_s3[disc_outer_tap*64+:32];
      disc_outer_q_q <= disc_acc_pad_s3[disc_outer_tap*64+32+:32];
    end
  end

  reg [31:0] lp_dot_s9;
  reg [31:0] lp_cross_s9;

  // The CORDIC takes one vector in each of the six feed cycles
  wire disc_outer_feed = disc_valid[6] || disc_valid[7];
  wire disc_feed = disc_valid[3] || disc_valid[4] || disc_valid[5] || disc_outer_feed ||
      disc_valid[9];
  reg cordic_in_valid;
  reg [31:0] cordic_in_x;
  reg [31:0] cordic_in_y;
  always @(*) begin
    cordic_in_valid = 1'b0;
    cordic_in_x = 32'd0;
    cordic_in_y = 32'd0;
    if (disc_feed) begin
      cordic_in_valid = 1'b1;
    end
    if (disc_valid[3]) begin
      cordic_in_x = $signed(disc_prompt_i_s3) >>> 2;
      cordic_in_y = $signed(disc_prompt_q_s3) >>> 2;
    end else if (disc_valid[4]) begin
      cordic_in_x = $signed(disc_early_i_s4) >>> 2;
      cordic_in_y = $signed(disc_early_q_s4) >>> 2;
    end else if (disc_valid[5]) begin
      cordic_in_x = $signed(disc_late_i_s4) >>> 2;
      cordic_in_y = $signed(disc_late_q_s4) >>> 2;
    end else if (disc_outer_feed) begin
      cordic_in_x = $signed(disc_outer_i_q) >>> 2;
      cordic_in_y = $signed(disc_outer_q_q) >>> 2;
    end else if (disc_valid[9]) begin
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
  reg  [79:0] lp_pi_i_nib_s6;
  reg  [79:0] lp_pq_q_nib_s6;
  reg  [79:0] lp_pi_q_nib_s6;
  reg  [79:0] lp_pq_i_nib_s6;
  reg  [23:0] lp_pi_i_lo_s7;
  reg  [23:0] lp_pi_i_hi_s7;
  reg  [23:0] lp_pq_q_lo_s7;
  reg  [23:0] lp_pq_q_hi_s7;
  reg  [23:0] lp_pi_q_lo_s7;
  reg  [23:0] lp_pi_q_hi_s7;
  reg  [23:0] lp_pq_i_lo_s7;
  reg  [23:0] lp_pq_i_hi_s7;
  reg  [31:0] lp_pi_i_s8;
  reg  [31:0] lp_pq_q_s8;
  reg  [31:0] lp_pi_q_s8;
  reg  [31:0] lp_pq_i_s8;

  wire [ 3:0] disc_prompt_shift_s4 = lp_pf_s4[264+:4];
  wire [15:0] disc_i16_s4 = sat_shift16(disc_prompt_i_s3, disc_prompt_shift_s4);
  wire [15:0] disc_q16_s4 = sat_shift16(disc_prompt_q_s3, disc_prompt_shift_s4);

  always @(posedge clk) begin
    if (disc_valid[4]) begin
      disc_i16_s5 <= disc_i16_s4;
      disc_q16_s5 <= disc_q16_s4;
    end
    if (disc_valid[5]) begin
      lp_pi_i_nib_s6 <= part_nibbles(lp_pi_s4, disc_i16_s5);
      lp_pq_q_nib_s6 <= part_nibbles(lp_pq_s4, disc_q16_s5);
      lp_pi_q_nib_s6 <= part_nibbles(lp_pi_s4, disc_q16_s5);
      lp_pq_i_nib_s6 <= part_nibbles(lp_pq_s4, disc_i16_s5);
      // Copies for the write-back, which keep the array off the product operands
      disc_i16_s6 <= disc_i16_s5;
      disc_q16_s6 <= disc_q16_s5;
    end
    if (disc_valid[6]) begin
      lp_pi_i_lo_s7 <= nibble_sum(lp_pi_i_nib_s6[39:0]);
      lp_pi_i_hi_s7 <= nibble_sum(lp_pi_i_nib_s6[79:40]);
      lp_pq_q_lo_s7 <= nibble_sum(lp_pq_q_nib_s6[39:0]);
      lp_pq_q_hi_s7 <= nibble_sum(lp_pq_q_nib_s6[79:40]);
      lp_pi_q_lo_s7 <= nibble_sum(lp_pi_q_nib_s6[39:0]);
      lp_pi_q_hi_s7 <= nibble_sum(lp_pi_q_nib_s6[79:40]);
      lp_pq_i_lo_s7 <= nibble_sum(lp_pq_i_nib_s6[39:0]);
      lp_pq_i_hi_s7 <= nibble_sum(lp_pq_i_nib_s6[79:40]);
    end
    if (disc_valid[7]) begin
      lp_pi_i_s8 <= part_sum(lp_pi_i_lo_s7, lp_pi_i_hi_s7);
      lp_pq_q_s8 <= part_sum(lp_pq_q_lo_s7, lp_pq_q_hi_s7);
      lp_pi_q_s8 <= part_sum(lp_pi_q_lo_s7, lp_pi_q_hi_s7);
      lp_pq_i_s8 <= part_sum(lp_pq_i_lo_s7, lp_pq_i_hi_s7);
    end
    if (disc_valid[8]) begin
      lp_dot_s9   <= lp_pi_i_s8 + lp_pq_q_s8;
      lp_cross_s9 <= lp_pi_q_s8 - lp_pq_i_s8;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 36 to 42: discriminators
  reg  [31:0] lp_mage_s38;
  reg  [31:0] lp_magl_s39;
  reg  [31:0] lp_num_s40;
  reg  [31:0] lp_den_s40;

  wire [15:0] disc_angle16 = cordic_out_ang[31:16];
  assign disc_ep16_s36 = lp_four_s36 ? disc_angle16 : fold_angle(disc_angle16);
  assign disc_ef16_s42 = ladder_fll_run_s42 ? fold_angle(disc_angle16) : 16'd0;
  wire [15:0] disc_fll_thr_s42 = lp_pf_s42[320+:16];
  wire signed [16:0] disc_ef17_s42 = {disc_ef16_s42[15], disc_ef16_s42};

  always @(posedge clk) begin
    if (disc_valid[37]) begin
      lp_mage_s38 <= cordic_out_mag;
    end
    if (disc_valid[38]) begin
      lp_magl_s39 <= cordic_out_mag;
    end
    if (disc_valid[39]) begin
      lp_num_s40 <= lp_magl_s39 - lp_mage_s38;
      lp_den_s40 <= lp_magl_s39 + lp_mage_s38;
    end
    if (disc_valid[42]) begin
      disc_fll_ind_s43 <= ladder_fll_run_s42 && (disc_ef17_s42 < $signed({1'b0, disc_fll_thr_s42}))
          && (disc_ef17_s42 > -$signed({1'b0, disc_fll_thr_s42}));
    end
  end

  assign disc_lock_counts_s42 = lp_pf_s42[352+:16];

  // ---------------------------------------------------------------------
  // Cycles 39 to 47: double-delta ratio, code-lock test and choice
  reg [29:0] lp_quarter_e2_s40;
  reg [29:0] lp_quarter_l2_s41;
  reg [30:0] lp_inner_diff_s40;
  reg [30:0] lp_inner_sum_s40;
  reg [31:0] lp_outer_diff_s42;
  reg [31:0] lp_outer_sum_s42;
  reg [31:0] lp_num_dd_s43;
  reg [31:0] lp_den_dd_s43;
  reg [28:0] lp_outer_abs_s43;
  reg [75:0] lp_cl_nib_s43;
  reg [23:0] lp_cl_lo_s44;
  reg [21:0] lp_cl_hi_s44;
  reg [37:0] lp_cl_prod_s45;
  reg lp_cl_hi_less_s46;
  reg lp_cl_hi_equal_s46;
  reg lp_cl_lo_less_s46;
  reg [2:0] lp_dd_gate_s5;
  reg [2:0] lp_dd_gate_tag_s5[0:7];
  reg [2:0] lp_dd_gate_s46;
  reg [31:0] lp_div_num_s48;
  reg [31:0] lp_div_den_s48;

  // Quarter magnitudes a, b, c and d of the early, late, outer early and outer late taps
  wire [30:0] disc_quarter_e = {1'b0, lp_mage_s38[31:2]};
  wire [30:0] disc_quarter_l = {1'b0, lp_magl_s39[31:2]};
  wire [31:0] disc_quarter_e2 = {2'd0, lp_quarter_e2_s40};
  wire [31:0] disc_quarter_l2 = {2'd0, lp_quarter_l2_s41};

  // CL_THR * (d + c) as four nibble products of the low 16 and high 14 bits of the sum
  wire [7:0] disc_cl_thr = lp_pf_s42[PROF_LADDER*32+LADDER_CL_THR_LSB+:8];
  wire [19:0] disc_cl_lo_lo = lp_outer_sum_s42[15:0] * disc_cl_thr[3:0];
  wire [19:0] disc_cl_lo_hi = lp_outer_sum_s42[15:0] * disc_cl_thr[7:4];
  wire [17:0] disc_cl_hi_lo = lp_outer_sum_s42[29:16] * disc_cl_thr[3:0];
  wire [17:0] disc_cl_hi_hi = lp_outer_sum_s42[29:16] * disc_cl_thr[7:4];
  wire [37:0] disc_cl_scaled = {1'b0, lp_outer_abs_s43, 8'd0};
  wire disc_code_lock_s46 = lp_cl_hi_less_s46 || (lp_cl_hi_equal_s46 && lp_cl_lo_less_s46);

  // Gates known at the issue: DD_EN, locked ladder, DN >= DD_COUNT
  wire [7:0] disc_dd_count = lp_pf_s4[PROF_LADDER*32+LADDER_DD_COUNT_LSB+:8];

  always @(posedge clk) begin
    if (disc_valid[4]) begin
      lp_dd_gate_s5 <= {
        lp_pf_s4[PROF_TAPS*32+TAPS_DD_EN], lp_ladder_s4 == LADDER_LOCKED, lp_dn_s4 >= disc_dd_count
      };
    end
    if (disc_valid[39]) begin
      lp_quarter_e2_s40 <= cordic_out_mag[31:2];
      lp_inner_diff_s40 <= disc_quarter_l - disc_quarter_e;
      lp_inner_sum_s40  <= disc_quarter_l + disc_quarter_e;
    end
    if (disc_valid[40]) begin
      lp_quarter_l2_s41 <= cordic_out_mag[31:2];
    end
    if (disc_valid[41]) begin
      lp_outer_diff_s42 <= disc_quarter_l2 - disc_quarter_e2;
      lp_outer_sum_s42  <= disc_quarter_l2 + disc_quarter_e2;
    end
    if (disc_valid[42]) begin
      lp_num_dd_s43 <= split_add({lp_inner_diff_s40, 1'b0}, ~lp_outer_diff_s42, 1'b1);
      lp_den_dd_s43 <= split_add({lp_inner_sum_s40, 1'b0}, lp_outer_sum_s42, 1'b0);
      lp_outer_abs_s43 <= lp_outer_diff_s42[31] ? 29'd0 - lp_outer_diff_s42[28:0] :
          lp_outer_diff_s42[28:0];
      lp_cl_nib_s43 <= {disc_cl_hi_hi, disc_cl_hi_lo, disc_cl_lo_hi, disc_cl_lo_lo};
    end
    if (disc_valid[43]) begin
      lp_cl_lo_s44 <= {4'd0, lp_cl_nib_s43[19:0]} + {lp_cl_nib_s43[39:20], 4'd0};
      lp_cl_hi_s44 <= {4'd0, lp_cl_nib_s43[57:40]} + {lp_cl_nib_s43[75:58], 4'd0};
    end
    if (disc_valid[44]) begin
      lp_cl_prod_s45 <= {lp_cl_hi_s44 + {14'd0, lp_cl_lo_s44[23:16]}, lp_cl_lo_s44[15:0]};
    end
    if (disc_valid[45]) begin
      lp_cl_hi_less_s46  <= disc_cl_scaled[37:19] < lp_cl_prod_s45[37:19];
      lp_cl_hi_equal_s46 <= disc_cl_scaled[37:19] == lp_cl_prod_s45[37:19];
      lp_cl_lo_less_s46  <= disc_cl_scaled[18:0] < lp_cl_prod_s45[18:0];
    end
    if (disc_valid[46]) begin
      disc_dd_sel_s47 <= (&lp_dd_gate_s46) && disc_code_lock_s46;
    end
    if (disc_valid[47]) begin
      lp_div_num_s48 <= disc_dd_sel_s47 ? lp_num_dd_s43 : lp_num_s40;
      lp_div_den_s48 <= disc_dd_sel_s47 ? lp_den_dd_s43 : lp_den_s40;
    end
  end

  // Fixed divider latency, as for the CORDIC
  /* verilator lint_off UNUSEDSIGNAL */
  wire div_out_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  jnd_divider u_divider (
      .clk          (clk),
      .rst_n        (rst_n),
      .div_in_valid (disc_valid[48]),
      .div_in_num   (lp_div_num_s48),
      .div_in_den   (lp_div_den_s48),
      .div_out_valid(div_out_valid),
      .div_out_quot (disc_ec16_s82)
  );

  // Values read more than eight cycles on: tag arrays, fetched a cycle ahead of use
  always @(posedge clk) begin
    if (disc_valid[4]) begin
      lp_four_tag_s4[disc_tag8[4]] <= lp_four_s4;
    end
    if (disc_valid[35]) begin
      lp_four_s36 <= lp_four_tag_s4[disc_tag8[35]];
    end
    if (disc_valid[4]) begin
      lp_pf_tag_s4[disc_tag8[4]] <= lp_pf_s4;
    end
    if (disc_valid[41]) begin
      lp_pf_s42 <= lp_pf_tag_s4[disc_tag8[41]];
    end
    if (disc_valid[5]) begin
      lp_dd_gate_tag_s5[disc_tag8[5]] <= lp_dd_gate_s5;
    end
    if (disc_valid[45]) begin
      lp_dd_gate_s46 <= lp_dd_gate_tag_s5[disc_tag8[45]];
    end
  end

endmodule
