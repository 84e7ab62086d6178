// Carrier and code loop filters of one issue, cycles 3 to 99 after it.
// The third-order PLL with FLL assist and the carrier-aided DLL run on
// 64-bit integrators. Each 64-bit add is split over two cycles and each gain
// product over three, so a stage holds one 32-bit add or one 16 by 4 product.
module jnd_loop_filter (
    input  wire         clk,
    // Issue valid and tag of every cycle, of which each unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 99:0] flt_valid,
    input  wire [399:0] flt_tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 63:0] flt_f1,
    input  wire [ 63:0] flt_f2,
    input  wire [ 63:0] flt_c,
    input  wire [ 47:0] flt_seed,
    input  wire [255:0] flt_gains,
    input  wire [ 63:0] flt_dd_gains,
    input  wire         flt_dd_sel,
    input  wire [ 15:0] flt_ep16,
    input  wire [ 15:0] flt_ef16,
    input  wire [ 15:0] flt_ec,
    output wire [ 47:0] flt_carr_out,
    output wire [ 31:0] flt_code_out,
    output wire [ 63:0] flt_f1_next,
    output wire [ 63:0] flt_f2_next,
    output wire [ 63:0] flt_c_next
);

  `include "jnd_defs.vh"

  // Arrays read more than 64 cycles after their write have 16 entries and take
  // the whole four-bit tag, the others take its low three bits
  wire [3:0] flt_tag16[0:99];
  wire [2:0] flt_tag8 [0:99];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 100; tag_index = tag_index + 1) begin : g_tag
      assign flt_tag16[tag_index] = flt_tag_flat[tag_index*4+:4];
      assign flt_tag8[tag_index]  = flt_tag_flat[tag_index*4+:3];
    end
  endgenerate

  function [63:0] gain_term;
    input [31:0] product;
    input [4:0] shift;
    begin
      gain_term = {{32{product[31]}}, product} << shift;
    end
  endfunction

  // Inputs of the issue
  reg [63:0] lp_f1_tag_s4[0:7];
  reg [63:0] lp_f1_s4;
  reg [63:0] lp_f1_s41;
  reg [63:0] lp_f2_tag_s4[0:7];
  reg [63:0] lp_f2_s4;
  reg [63:0] lp_f2_s41;
  reg [63:0] lp_c_tag_s4[0:15];
  reg [63:0] lp_c_s4;
  reg [63:0] lp_c_s87;
  reg [47:0] lp_seed_tag_s4[0:7];
  reg [47:0] lp_seed_s4;
  reg [47:0] lp_seed_s53;
  reg [255:0] lp_pf_tag_s4[0:7];
  reg [255:0] lp_pf_s4;
  reg [63:0] lp_ddg_tag_s4[0:7];
  reg [63:0] lp_ddg_s4;
  // Fetches of whole profile words; synthesis trims the fields left unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [255:0] lp_pf_s37;
  reg [255:0] lp_pf_s43;
  reg [255:0] lp_pf_s56;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] lp_ep16_s37;
  reg [15:0] lp_ef16_s43;

  always @(posedge clk) begin
    if (flt_valid[3]) begin
      lp_f1_s4   <= flt_f1;
      lp_f2_s4   <= flt_f2;
      lp_c_s4    <= flt_c;
      lp_seed_s4 <= flt_seed;
      lp_pf_s4   <= flt_gains;
      lp_ddg_s4  <= flt_dd_gains;
    end
    if (flt_valid[36]) begin
      lp_ep16_s37 <= flt_ep16;
    end
    if (flt_valid[42]) begin
      lp_ef16_s43 <= flt_ef16;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 37 to 53: carrier filter
  reg [79:0] lp_mp1_nib_s38;
  reg [23:0] lp_mp1_lo_s39;
  reg [23:0] lp_mp1_hi_s39;
  reg [79:0] lp_mp2_nib_s38;
  reg [23:0] lp_mp2_lo_s39;
  reg [23:0] lp_mp2_hi_s39;
  reg [79:0] lp_mp3_nib_s38;
  reg [23:0] lp_mp3_lo_s39;
  reg [23:0] lp_mp3_hi_s39;
  reg [31:0] lp_mp1_s40;
  reg [31:0] lp_mp2_s40;
  reg [31:0] lp_mp3_s40;
  reg [63:0] lp_gp1_tag_s41 [0:7];
  reg [63:0] lp_gp1_s41;
  reg [63:0] lp_gp1_s50;
  reg [63:0] lp_gp2_s41;
  reg [63:0] lp_gp3_s41;
  reg [32:0] lp_f1a_lo_s42;
  reg [32:0] lp_x_lo_s42;
  reg [63:0] lp_f1a_s43;
  reg [63:0] lp_x_s43;
  reg [79:0] lp_mf1_nib_s44;
  reg [23:0] lp_mf1_lo_s45;
  reg [23:0] lp_mf1_hi_s45;
  reg [79:0] lp_mf2_nib_s44;
  reg [23:0] lp_mf2_lo_s45;
  reg [23:0] lp_mf2_hi_s45;
  reg [31:0] lp_mf1_s46;
  reg [31:0] lp_mf2_s46;
  reg [63:0] lp_gf1_s47;
  reg [63:0] lp_gf2_s47;
  reg [32:0] lp_f1n_lo_s48;
  reg [32:0] lp_y_lo_s48;
  reg [63:0] lp_f1n_tag_s49 [0:7];
  reg [63:0] lp_f1n_s49;
  reg [63:0] lp_f1n_s99;
  reg [63:0] lp_y_s49;
  reg [32:0] lp_f2n_lo_s50;
  reg [63:0] lp_f2n_tag_s51 [0:7];
  reg [63:0] lp_f2n_s51;
  reg [63:0] lp_f2n_s99;
  reg [32:0] lp_cs_lo_s52;
  reg [63:0] lp_cs_tag_s53  [0:7];
  reg [63:0] lp_cs_s53;
  // The 16 fraction bits fall away in the rate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] lp_cs_s99;
  /* verilator lint_on UNUSEDSIGNAL */

  // Product of a 16-bit error and a signed gain in three cycles: four 16 by 4
  // nibble products, their sums per byte, and the sum of the two bytes. The
  // aiding product takes the same steps on each half of its 32-bit operand.
  function [79:0] part_nibbles;
    input [15:0] error;
    input [15:0] gain_value;
    reg [19:0] nibble0;
    reg [19:0] nibble1;
    reg [19:0] nibble2;
    reg [19:0] nibble3;
    begin
      nibble0 = $signed(error) * $signed({1'b0, gain_value[3:0]});
      nibble1 = $signed(error) * $signed({1'b0, gain_value[7:4]});
      nibble2 = $signed(error) * $signed({1'b0, gain_value[11:8]});
      nibble3 = $signed(error) * $signed(gain_value[15:12]);
      part_nibbles = {nibble3, nibble2, nibble1, nibble0};
    end
  endfunction

  function [83:0] wide_nibbles;
    input [16:0] left;
    input [15:0] right;
    reg [20:0] nibble0;
    reg [20:0] nibble1;
    reg [20:0] nibble2;
    reg [20:0] nibble3;
    begin
      nibble0 = $signed(left) * $signed({1'b0, right[3:0]});
      nibble1 = $signed(left) * $signed({1'b0, right[7:4]});
      nibble2 = $signed(left) * $signed({1'b0, right[11:8]});
      nibble3 = $signed(left) * $signed(right[15:12]);
      wide_nibbles = {nibble3, nibble2, nibble1, nibble0};
    end
  endfunction

  function [24:0] wide_nibble_sum;
    input [41:0] nibbles;
    begin
      wide_nibble_sum = {{4{nibbles[20]}}, nibbles[20:0]} + {nibbles[41:21], 4'd0};
    end
  endfunction

  function [23:0] nibble_sum;
    input [39:0] nibbles;
    begin
      nibble_sum = {{4{nibbles[19]}}, nibbles[19:0]} + {nibbles[39:20], 4'd0};
    end
  endfunction

  // 32-bit sums in two carry-selected halves, so that no carry ripples
  // through 32 bits in one cycle. Those paths came within 100 ps of the clock.
  function [32:0] carry_add;
    input [31:0] left;
    input [31:0] right;
    input carry_in;
    reg [16:0] low;
    reg [16:0] high;
    reg [16:0] high_carry;
    begin
      low = {1'b0, left[15:0]} + {1'b0, right[15:0]} + {16'd0, carry_in};
      high = {1'b0, left[31:16]} + {1'b0, right[31:16]};
      high_carry = {1'b0, left[31:16]} + {1'b0, right[31:16]} + 17'd1;
      carry_add = {low[16] ? high_carry : high, low[15:0]};
    end
  endfunction

  function [31:0] high_add;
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
      high_add = {low[16] ? high_carry : high, low[15:0]};
    end
  endfunction

  function [31:0] part_sum;
    input [23:0] low;
    input [23:0] high;
    begin
      part_sum = {{8{low[23]}}, low} + {high, 8'd0};
    end
  endfunction

  wire [15:0] kp1 = lp_pf_s37[0+:16];
  wire [15:0] kp2 = lp_pf_s37[32+:16];
  wire [15:0] kp3 = lp_pf_s37[64+:16];
  wire [ 4:0] sp1 = lp_pf_s37[16+:5];
  wire [ 4:0] sp2 = lp_pf_s37[48+:5];
  wire [ 4:0] sp3 = lp_pf_s37[80+:5];
  wire [15:0] kf1 = lp_pf_s43[96+:16];
  wire [15:0] kf2 = lp_pf_s43[128+:16];
  wire [ 4:0] sf1 = lp_pf_s43[112+:5];
  wire [ 4:0] sf2 = lp_pf_s43[144+:5];

  always @(posedge clk) begin
    if (flt_valid[37]) begin
      lp_mp1_nib_s38 <= part_nibbles(lp_ep16_s37, kp1);
      lp_mp2_nib_s38 <= part_nibbles(lp_ep16_s37, kp2);
      lp_mp3_nib_s38 <= part_nibbles(lp_ep16_s37, kp3);
    end
    if (flt_valid[38]) begin
      lp_mp1_lo_s39 <= nibble_sum(lp_mp1_nib_s38[39:0]);
      lp_mp1_hi_s39 <= nibble_sum(lp_mp1_nib_s38[79:40]);
      lp_mp2_lo_s39 <= nibble_sum(lp_mp2_nib_s38[39:0]);
      lp_mp2_hi_s39 <= nibble_sum(lp_mp2_nib_s38[79:40]);
      lp_mp3_lo_s39 <= nibble_sum(lp_mp3_nib_s38[39:0]);
      lp_mp3_hi_s39 <= nibble_sum(lp_mp3_nib_s38[79:40]);
    end
    if (flt_valid[39]) begin
      lp_mp1_s40 <= part_sum(lp_mp1_lo_s39, lp_mp1_hi_s39);
      lp_mp2_s40 <= part_sum(lp_mp2_lo_s39, lp_mp2_hi_s39);
      lp_mp3_s40 <= part_sum(lp_mp3_lo_s39, lp_mp3_hi_s39);
    end
    if (flt_valid[40]) begin
      lp_gp1_s41 <= gain_term(lp_mp1_s40, sp1);
      lp_gp2_s41 <= gain_term(lp_mp2_s40, sp2);
      lp_gp3_s41 <= gain_term(lp_mp3_s40, sp3);
    end
    if (flt_valid[41]) begin
      lp_f1a_lo_s42 <= carry_add(lp_f1_s41[31:0], lp_gp3_s41[31:0], 1'b0);
      lp_x_lo_s42   <= carry_add(lp_f2_s41[31:0], lp_gp2_s41[31:0], 1'b0);
    end
    if (flt_valid[42]) begin
      lp_f1a_s43 <= {
        high_add(lp_f1_s41[63:32], lp_gp3_s41[63:32], lp_f1a_lo_s42[32]), lp_f1a_lo_s42[31:0]
      };
      lp_x_s43 <= {
        high_add(lp_f2_s41[63:32], lp_gp2_s41[63:32], lp_x_lo_s42[32]), lp_x_lo_s42[31:0]
      };
    end
    if (flt_valid[43]) begin
      lp_mf1_nib_s44 <= part_nibbles(lp_ef16_s43, kf1);
      lp_mf2_nib_s44 <= part_nibbles(lp_ef16_s43, kf2);
    end
    if (flt_valid[44]) begin
      lp_mf1_lo_s45 <= nibble_sum(lp_mf1_nib_s44[39:0]);
      lp_mf1_hi_s45 <= nibble_sum(lp_mf1_nib_s44[79:40]);
      lp_mf2_lo_s45 <= nibble_sum(lp_mf2_nib_s44[39:0]);
      lp_mf2_hi_s45 <= nibble_sum(lp_mf2_nib_s44[79:40]);
    end
    if (flt_valid[45]) begin
      lp_mf1_s46 <= part_sum(lp_mf1_lo_s45, lp_mf1_hi_s45);
      lp_mf2_s46 <= part_sum(lp_mf2_lo_s45, lp_mf2_hi_s45);
    end
    if (flt_valid[46]) begin
      lp_gf1_s47 <= gain_term(lp_mf1_s46, sf1);
      lp_gf2_s47 <= gain_term(lp_mf2_s46, sf2);
    end
    if (flt_valid[47]) begin
      lp_f1n_lo_s48 <= carry_add(lp_f1a_s43[31:0], lp_gf2_s47[31:0], 1'b0);
      lp_y_lo_s48   <= carry_add(lp_x_s43[31:0], lp_gf1_s47[31:0], 1'b0);
    end
    if (flt_valid[48]) begin
      lp_f1n_s49 <= {
        high_add(lp_f1a_s43[63:32], lp_gf2_s47[63:32], lp_f1n_lo_s48[32]), lp_f1n_lo_s48[31:0]
      };
      lp_y_s49 <= {
        high_add(lp_x_s43[63:32], lp_gf1_s47[63:32], lp_y_lo_s48[32]), lp_y_lo_s48[31:0]
      };
    end
    if (flt_valid[49]) begin
      lp_f2n_lo_s50 <= carry_add(lp_y_s49[31:0], lp_f1n_s49[31:0], 1'b0);
    end
    if (flt_valid[50]) begin
      lp_f2n_s51 <= {
        high_add(lp_y_s49[63:32], lp_f1n_s49[63:32], lp_f2n_lo_s50[32]), lp_f2n_lo_s50[31:0]
      };
    end
    if (flt_valid[51]) begin
      lp_cs_lo_s52 <= carry_add(lp_f2n_s51[31:0], lp_gp1_s50[31:0], 1'b0);
    end
    if (flt_valid[52]) begin
      lp_cs_s53 <= {
        high_add(lp_f2n_s51[63:32], lp_gp1_s50[63:32], lp_cs_lo_s52[32]), lp_cs_lo_s52[31:0]
      };
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 53 to 63: carrier-to-code aiding. The 32 by 16 product is eight
  // 16 by 4 nibble products, summed per byte, in pairs, and then as a split
  // 48-bit add.

  reg [32:0] lp_dc_lo_s54;
  // The low byte falls away in the shift by 8
  /* verilator lint_off UNUSEDSIGNAL */
  reg [48:0] lp_dc_s55;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] lp_dcarr_s56;
  reg [83:0] lp_m0_nib_s57;
  reg [79:0] lp_m1_nib_s57;
  reg [24:0] lp_m0_lo_s58;
  reg [24:0] lp_m0_hi_s58;
  reg [23:0] lp_m1_lo_s58;
  reg [23:0] lp_m1_hi_s58;
  reg [32:0] lp_mlo_s59;
  reg [31:0] lp_mhi_s59;
  reg [32:0] lp_prod_lo_s60;
  reg [47:0] lp_prod_s61;
  reg [47:0] lp_aid_tag_s62[0:7];
  reg [47:0] lp_aid_s62;
  reg [47:0] lp_aid_s91;

  wire [31:0] carr_out_lo = lp_cs_s53[47:16];
  wire [15:0] carr_out_hi = lp_cs_s53[63:48];
  wire signed [40:0] dc_shift = lp_dc_s55[48:8];
  wire [15:0] aid_ratio = lp_pf_s56[7*32+:16];
  wire [4:0] aid_shift = lp_pf_s56[7*32+16+:5];
  wire [15:0] dcarr_low = lp_dcarr_s56[15:0];
  wire [15:0] dcarr_high = lp_dcarr_s56[31:16];
  wire [31:0] mhi_low = {lp_mhi_s59[15:0], 16'd0};
  wire [15:0] mhi_high = lp_mhi_s59[31:16];
  wire [15:0] mlo_high = {16{lp_mlo_s59[32]}};

  always @(posedge clk) begin
    if (flt_valid[53]) begin
      lp_dc_lo_s54 <= carry_add(carr_out_lo, ~lp_seed_s53[31:0], 1'b1);
    end
    if (flt_valid[54]) begin
      lp_dc_s55 <= {
        {carr_out_hi[15], carr_out_hi} + ~{lp_seed_s53[47], lp_seed_s53[47:32]}
            + {16'd0, lp_dc_lo_s54[32]},
        lp_dc_lo_s54[31:0]
      };
    end
    if (flt_valid[55]) begin
      lp_dcarr_s56 <= (dc_shift > 41'sh0_7FFF_FFFF) ? 32'h7FFF_FFFF :
          (dc_shift < -41'sh0_8000_0000) ? 32'h8000_0000 : dc_shift[31:0];
    end
    if (flt_valid[56]) begin
      lp_m0_nib_s57 <= wide_nibbles({1'b0, dcarr_low}, aid_ratio);
      lp_m1_nib_s57 <= part_nibbles(dcarr_high, aid_ratio);
    end
    if (flt_valid[57]) begin
      lp_m0_lo_s58 <= wide_nibble_sum(lp_m0_nib_s57[41:0]);
      lp_m0_hi_s58 <= wide_nibble_sum(lp_m0_nib_s57[83:42]);
      lp_m1_lo_s58 <= nibble_sum(lp_m1_nib_s57[39:0]);
      lp_m1_hi_s58 <= nibble_sum(lp_m1_nib_s57[79:40]);
    end
    if (flt_valid[58]) begin
      lp_mlo_s59 <= {{8{lp_m0_lo_s58[24]}}, lp_m0_lo_s58} + {lp_m0_hi_s58, 8'd0};
      lp_mhi_s59 <= part_sum(lp_m1_lo_s58, lp_m1_hi_s58);
    end
    if (flt_valid[59]) begin
      lp_prod_lo_s60 <= carry_add(mhi_low, lp_mlo_s59[31:0], 1'b0);
    end
    if (flt_valid[60]) begin
      lp_prod_s61 <= {mhi_high + mlo_high + {15'd0, lp_prod_lo_s60[32]}, lp_prod_lo_s60[31:0]};
    end
    if (flt_valid[61]) begin
      lp_aid_s62 <= $signed(lp_prod_s61) >>> aid_shift;
    end
  end

  // ---------------------------------------------------------------------
  // Cycle 47: DLL gains of the discriminator in use
  // Reads of whole profile words; synthesis trims the fields left unread
  /* verilator lint_off UNUSEDSIGNAL */
  wire [255:0] flt_pf_s47 = lp_pf_tag_s4[flt_tag8[47]];
  wire [63:0] flt_ddg_s47 = lp_ddg_tag_s4[flt_tag8[47]];
  /* verilator lint_on UNUSEDSIGNAL */
  reg [41:0] lp_dll_gain_s48;
  reg [41:0] lp_dll_gain_tag_s48[0:7];
  reg [41:0] lp_dll_gain_s83;

  always @(posedge clk) begin
    if (flt_valid[47]) begin
      lp_dll_gain_s48 <= flt_dd_sel ?
          {flt_ddg_s47[48+:5], flt_ddg_s47[32+:16], flt_ddg_s47[16+:5], flt_ddg_s47[0+:16]} :
          {flt_pf_s47[208+:5], flt_pf_s47[192+:16], flt_pf_s47[176+:5], flt_pf_s47[160+:16]};
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 82 to 94: code filter

  reg [15:0] lp_ec_s83;
  reg [79:0] lp_md1_nib_s84;
  reg [23:0] lp_md1_lo_s85;
  reg [23:0] lp_md1_hi_s85;
  reg [79:0] lp_md2_nib_s84;
  reg [23:0] lp_md2_lo_s85;
  reg [23:0] lp_md2_hi_s85;
  reg [31:0] lp_md1_s86;
  reg [31:0] lp_md2_s86;
  reg [63:0] lp_gd1_s87;
  reg [63:0] lp_gd2_s87;
  reg [32:0] lp_cn_lo_s88;
  reg [63:0] lp_cn_tag_s89[0:7];
  reg [63:0] lp_cn_s89;
  reg [63:0] lp_cn_s99;
  reg [32:0] lp_cd_lo_s90;
  // The 16 fraction bits fall away in the rate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] lp_cd_s91;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [32:0] lp_code_lo_s92;
  reg [48:0] lp_code_s93;
  reg [31:0] lp_code_out_s94;

  wire [15:0] kd1 = lp_dll_gain_s83[0+:16];
  wire [4:0] sd1 = lp_dll_gain_s83[16+:5];
  wire [15:0] kd2 = lp_dll_gain_s83[21+:16];
  wire [4:0] sd2 = lp_dll_gain_s83[37+:5];
  wire [31:0] cd_rate_lo = lp_cd_s91[47:16];
  wire [31:0] aid_lo = lp_aid_s91[31:0];
  wire [16:0] cd_rate_hi = {lp_cd_s91[63], lp_cd_s91[63:48]};
  wire [16:0] aid_hi = {lp_aid_s91[47], lp_aid_s91[47:32]};
  wire signed [48:0] code_sum = lp_code_s93;

  always @(posedge clk) begin
    if (flt_valid[82]) begin
      lp_ec_s83 <= flt_ec;
    end
    if (flt_valid[83]) begin
      lp_md1_nib_s84 <= part_nibbles(lp_ec_s83, kd1);
      lp_md2_nib_s84 <= part_nibbles(lp_ec_s83, kd2);
    end
    if (flt_valid[84]) begin
      lp_md1_lo_s85 <= nibble_sum(lp_md1_nib_s84[39:0]);
      lp_md1_hi_s85 <= nibble_sum(lp_md1_nib_s84[79:40]);
      lp_md2_lo_s85 <= nibble_sum(lp_md2_nib_s84[39:0]);
      lp_md2_hi_s85 <= nibble_sum(lp_md2_nib_s84[79:40]);
    end
    if (flt_valid[85]) begin
      lp_md1_s86 <= part_sum(lp_md1_lo_s85, lp_md1_hi_s85);
      lp_md2_s86 <= part_sum(lp_md2_lo_s85, lp_md2_hi_s85);
    end
    if (flt_valid[86]) begin
      lp_gd1_s87 <= gain_term(lp_md1_s86, sd1);
      lp_gd2_s87 <= gain_term(lp_md2_s86, sd2);
    end
    if (flt_valid[87]) begin
      lp_cn_lo_s88 <= carry_add(lp_c_s87[31:0], lp_gd2_s87[31:0], 1'b0);
    end
    if (flt_valid[88]) begin
      lp_cn_s89 <= {
        high_add(lp_c_s87[63:32], lp_gd2_s87[63:32], lp_cn_lo_s88[32]), lp_cn_lo_s88[31:0]
      };
    end
    if (flt_valid[89]) begin
      lp_cd_lo_s90 <= carry_add(lp_cn_s89[31:0], lp_gd1_s87[31:0], 1'b0);
    end
    if (flt_valid[90]) begin
      lp_cd_s91 <= {
        high_add(lp_cn_s89[63:32], lp_gd1_s87[63:32], lp_cd_lo_s90[32]), lp_cd_lo_s90[31:0]
      };
    end
    if (flt_valid[91]) begin
      lp_code_lo_s92 <= carry_add(cd_rate_lo, aid_lo, 1'b0);
    end
    if (flt_valid[92]) begin
      lp_code_s93 <= {cd_rate_hi + aid_hi + {16'd0, lp_code_lo_s92[32]}, lp_code_lo_s92[31:0]};
    end
    if (flt_valid[93]) begin
      lp_code_out_s94 <= (code_sum < 0) ? 32'd0 :
          (code_sum > 49'sh0_0000_7FFF_FFFF) ? CODE_RATE_MAX : code_sum[31:0];
    end
  end

  assign flt_carr_out = lp_cs_s99[63:16];
  assign flt_code_out = lp_code_out_s94;
  assign flt_f1_next  = lp_f1n_s99;
  assign flt_f2_next  = lp_f2n_s99;
  assign flt_c_next   = lp_cn_s99;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (flt_valid[4]) begin
      lp_f1_tag_s4[flt_tag8[4]] <= lp_f1_s4;
    end
    if (flt_valid[40]) begin
      lp_f1_s41 <= lp_f1_tag_s4[flt_tag8[40]];
    end
    if (flt_valid[4]) begin
      lp_f2_tag_s4[flt_tag8[4]] <= lp_f2_s4;
    end
    if (flt_valid[40]) begin
      lp_f2_s41 <= lp_f2_tag_s4[flt_tag8[40]];
    end
    if (flt_valid[4]) begin
      lp_c_tag_s4[flt_tag16[4]] <= lp_c_s4;
    end
    if (flt_valid[86]) begin
      lp_c_s87 <= lp_c_tag_s4[flt_tag16[86]];
    end
    if (flt_valid[4]) begin
      lp_seed_tag_s4[flt_tag8[4]] <= lp_seed_s4;
    end
    if (flt_valid[52]) begin
      lp_seed_s53 <= lp_seed_tag_s4[flt_tag8[52]];
    end
    if (flt_valid[4]) begin
      lp_pf_tag_s4[flt_tag8[4]]  <= lp_pf_s4;
      lp_ddg_tag_s4[flt_tag8[4]] <= lp_ddg_s4;
    end
    if (flt_valid[36]) begin
      lp_pf_s37 <= lp_pf_tag_s4[flt_tag8[36]];
    end
    if (flt_valid[42]) begin
      lp_pf_s43 <= lp_pf_tag_s4[flt_tag8[42]];
    end
    if (flt_valid[55]) begin
      lp_pf_s56 <= lp_pf_tag_s4[flt_tag8[55]];
    end
    if (flt_valid[48]) begin
      lp_dll_gain_tag_s48[flt_tag8[48]] <= lp_dll_gain_s48;
    end
    if (flt_valid[82]) begin
      lp_dll_gain_s83 <= lp_dll_gain_tag_s48[flt_tag8[82]];
    end
    if (flt_valid[41]) begin
      lp_gp1_tag_s41[flt_tag8[41]] <= lp_gp1_s41;
    end
    if (flt_valid[49]) begin
      lp_gp1_s50 <= lp_gp1_tag_s41[flt_tag8[49]];
    end
    if (flt_valid[49]) begin
      lp_f1n_tag_s49[flt_tag8[49]] <= lp_f1n_s49;
    end
    if (flt_valid[98]) begin
      lp_f1n_s99 <= lp_f1n_tag_s49[flt_tag8[98]];
    end
    if (flt_valid[51]) begin
      lp_f2n_tag_s51[flt_tag8[51]] <= lp_f2n_s51;
    end
    if (flt_valid[98]) begin
      lp_f2n_s99 <= lp_f2n_tag_s51[flt_tag8[98]];
    end
    if (flt_valid[53]) begin
      lp_cs_tag_s53[flt_tag8[53]] <= lp_cs_s53;
    end
    if (flt_valid[98]) begin
      lp_cs_s99 <= lp_cs_tag_s53[flt_tag8[98]];
    end
    if (flt_valid[62]) begin
      lp_aid_tag_s62[flt_tag8[62]] <= lp_aid_s62;
    end
    if (flt_valid[90]) begin
      lp_aid_s91 <= lp_aid_tag_s62[flt_tag8[90]];
    end
    if (flt_valid[89]) begin
      lp_cn_tag_s89[flt_tag8[89]] <= lp_cn_s89;
    end
    if (flt_valid[98]) begin
      lp_cn_s99 <= lp_cn_tag_s89[flt_tag8[98]];
    end
  end

endmodule
