// Carrier and code loop filters of one issue, cycles 3 to 59 after it.
// The third-order PLL with FLL assist and the carrier-aided DLL run on
// 64-bit integrators. Each 64-bit add and each 16 by 16 product is split over
// two cycles, so a stage holds one 32-bit add or one 16 by 8 product.
module jnd_loop_filter (
    input  wire         clk,
    // Issue valid and tag of every cycle, of which each unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 59:0] pv,
    input  wire [179:0] tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 63:0] flt_f1,
    input  wire [ 63:0] flt_f2,
    input  wire [ 63:0] flt_c,
    input  wire [ 47:0] flt_seed,
    input  wire [255:0] flt_gains,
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

  wire [2:0] tag_d[0:59];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 60; tag_index = tag_index + 1) begin : g_tag
      assign tag_d[tag_index] = tag_flat[tag_index*3+:3];
    end
  endgenerate

  // Tag of the issue in each cycle
  wire [2:0] t51 = tag_d[51];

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
  reg [63:0] lp_f1_s24;
  reg [63:0] lp_f2_tag_s4[0:7];
  reg [63:0] lp_f2_s4;
  reg [63:0] lp_f2_s24;
  reg [63:0] lp_c_tag_s4[0:7];
  reg [63:0] lp_c_s4;
  reg [63:0] lp_c_s46;
  reg [47:0] lp_seed_tag_s4[0:7];
  reg [47:0] lp_seed_s4;
  reg [47:0] lp_seed_s35;
  reg [255:0] lp_pf_tag_s4[0:7];
  reg [255:0] lp_pf_s4;
  // Fetches of whole profile words; synthesis trims the fields left unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [255:0] lp_pf_s21;
  reg [255:0] lp_pf_s38;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [15:0] lp_ep16_s21;
  reg [15:0] lp_ef16_s26;

  always @(posedge clk) begin
    if (pv[3]) begin
      lp_f1_s4   <= flt_f1;
      lp_f2_s4   <= flt_f2;
      lp_c_s4    <= flt_c;
      lp_seed_s4 <= flt_seed;
      lp_pf_s4   <= flt_gains;
    end
    if (pv[20]) begin
      lp_ep16_s21 <= flt_ep16;
    end
    if (pv[25]) begin
      lp_ef16_s26 <= flt_ef16;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 21 to 35: carrier filter. Each 16 by 16 product takes two cycles,
  // two 16 by 8 partial products and then their sum, and each 64-bit add is
  // split over two cycles.
  reg [23:0] lp_mp1_lo_s22;
  reg [23:0] lp_mp1_hi_s22;
  reg [23:0] lp_mp2_lo_s22;
  reg [23:0] lp_mp2_hi_s22;
  reg [23:0] lp_mp3_lo_s22;
  reg [23:0] lp_mp3_hi_s22;
  reg [31:0] lp_mp1_s23;
  reg [31:0] lp_mp2_s23;
  reg [31:0] lp_mp3_s23;
  reg [63:0] lp_gp1_tag_s24[0:7];
  reg [63:0] lp_gp1_s24;
  reg [63:0] lp_gp1_s33;
  reg [63:0] lp_gp2_s24;
  reg [63:0] lp_gp3_s24;
  reg [32:0] lp_f1a_lo_s25;
  reg [32:0] lp_x_lo_s25;
  reg [63:0] lp_f1a_s26;
  reg [63:0] lp_x_s26;
  reg [23:0] lp_mf1_lo_s27;
  reg [23:0] lp_mf1_hi_s27;
  reg [23:0] lp_mf2_lo_s27;
  reg [23:0] lp_mf2_hi_s27;
  reg [31:0] lp_mf1_s28;
  reg [31:0] lp_mf2_s28;
  reg [63:0] lp_gf1_s29;
  reg [63:0] lp_gf2_s29;
  reg [32:0] lp_f1n_lo_s30;
  reg [32:0] lp_y_lo_s30;
  reg [63:0] lp_f1n_tag_s31[0:7];
  reg [63:0] lp_f1n_s31;
  reg [63:0] lp_f1n_s59;
  reg [63:0] lp_y_s31;
  reg [32:0] lp_f2n_lo_s32;
  reg [63:0] lp_f2n_tag_s33[0:7];
  reg [63:0] lp_f2n_s33;
  reg [63:0] lp_f2n_s59;
  reg [32:0] lp_cs_lo_s34;
  reg [63:0] lp_cs_tag_s35 [0:7];
  reg [63:0] lp_cs_s35;
  // The 16 fraction bits fall away in the rate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] lp_cs_s59;
  /* verilator lint_on UNUSEDSIGNAL */

  // Product of a 16-bit error and a signed gain from two partial products
  // Each partial product reads one byte of its right operand
  /* verilator lint_off UNUSEDSIGNAL */
  function [23:0] part_low;
    input [15:0] error;
    input [15:0] gain_value;
    begin
      part_low = $signed(error) * $signed({1'b0, gain_value[7:0]});
    end
  endfunction

  function [23:0] part_high;
    input [15:0] error;
    input [15:0] gain_value;
    begin
      part_high = $signed(error) * $signed(gain_value[15:8]);
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [31:0] part_sum;
    input [23:0] low;
    input [23:0] high;
    begin
      part_sum = {{8{low[23]}}, low} + {high, 8'd0};
    end
  endfunction

  wire [15:0] kp1 = lp_pf_s21[0+:16];
  wire [15:0] kp2 = lp_pf_s21[32+:16];
  wire [15:0] kp3 = lp_pf_s21[64+:16];
  wire [ 4:0] sp1 = lp_pf_s21[16+:5];
  wire [ 4:0] sp2 = lp_pf_s21[48+:5];
  wire [ 4:0] sp3 = lp_pf_s21[80+:5];
  wire [15:0] kf1 = lp_pf_s21[96+:16];
  wire [15:0] kf2 = lp_pf_s21[128+:16];
  wire [ 4:0] sf1 = lp_pf_s21[112+:5];
  wire [ 4:0] sf2 = lp_pf_s21[144+:5];

  always @(posedge clk) begin
    if (pv[21]) begin
      lp_mp1_lo_s22 <= part_low(lp_ep16_s21, kp1);
      lp_mp1_hi_s22 <= part_high(lp_ep16_s21, kp1);
      lp_mp2_lo_s22 <= part_low(lp_ep16_s21, kp2);
      lp_mp2_hi_s22 <= part_high(lp_ep16_s21, kp2);
      lp_mp3_lo_s22 <= part_low(lp_ep16_s21, kp3);
      lp_mp3_hi_s22 <= part_high(lp_ep16_s21, kp3);
    end
    if (pv[22]) begin
      lp_mp1_s23 <= part_sum(lp_mp1_lo_s22, lp_mp1_hi_s22);
      lp_mp2_s23 <= part_sum(lp_mp2_lo_s22, lp_mp2_hi_s22);
      lp_mp3_s23 <= part_sum(lp_mp3_lo_s22, lp_mp3_hi_s22);
    end
    if (pv[23]) begin
      lp_gp1_s24 <= gain_term(lp_mp1_s23, sp1);
      lp_gp2_s24 <= gain_term(lp_mp2_s23, sp2);
      lp_gp3_s24 <= gain_term(lp_mp3_s23, sp3);
    end
    if (pv[24]) begin
      lp_f1a_lo_s25 <= {1'b0, lp_f1_s24[31:0]} + {1'b0, lp_gp3_s24[31:0]};
      lp_x_lo_s25   <= {1'b0, lp_f2_s24[31:0]} + {1'b0, lp_gp2_s24[31:0]};
    end
    if (pv[25]) begin
      lp_f1a_s26 <= {
        lp_f1_s24[63:32] + lp_gp3_s24[63:32] + {31'd0, lp_f1a_lo_s25[32]}, lp_f1a_lo_s25[31:0]
      };
      lp_x_s26 <= {
        lp_f2_s24[63:32] + lp_gp2_s24[63:32] + {31'd0, lp_x_lo_s25[32]}, lp_x_lo_s25[31:0]
      };
    end
    if (pv[26]) begin
      lp_mf1_lo_s27 <= part_low(lp_ef16_s26, kf1);
      lp_mf1_hi_s27 <= part_high(lp_ef16_s26, kf1);
      lp_mf2_lo_s27 <= part_low(lp_ef16_s26, kf2);
      lp_mf2_hi_s27 <= part_high(lp_ef16_s26, kf2);
    end
    if (pv[27]) begin
      lp_mf1_s28 <= part_sum(lp_mf1_lo_s27, lp_mf1_hi_s27);
      lp_mf2_s28 <= part_sum(lp_mf2_lo_s27, lp_mf2_hi_s27);
    end
    if (pv[28]) begin
      lp_gf1_s29 <= gain_term(lp_mf1_s28, sf1);
      lp_gf2_s29 <= gain_term(lp_mf2_s28, sf2);
    end
    if (pv[29]) begin
      lp_f1n_lo_s30 <= {1'b0, lp_f1a_s26[31:0]} + {1'b0, lp_gf2_s29[31:0]};
      lp_y_lo_s30   <= {1'b0, lp_x_s26[31:0]} + {1'b0, lp_gf1_s29[31:0]};
    end
    if (pv[30]) begin
      lp_f1n_s31 <= {
        lp_f1a_s26[63:32] + lp_gf2_s29[63:32] + {31'd0, lp_f1n_lo_s30[32]}, lp_f1n_lo_s30[31:0]
      };
      lp_y_s31 <= {
        lp_x_s26[63:32] + lp_gf1_s29[63:32] + {31'd0, lp_y_lo_s30[32]}, lp_y_lo_s30[31:0]
      };
    end
    if (pv[31]) begin
      lp_f2n_lo_s32 <= {1'b0, lp_y_s31[31:0]} + {1'b0, lp_f1n_s31[31:0]};
    end
    if (pv[32]) begin
      lp_f2n_s33 <= {
        lp_y_s31[63:32] + lp_f1n_s31[63:32] + {31'd0, lp_f2n_lo_s32[32]}, lp_f2n_lo_s32[31:0]
      };
    end
    if (pv[33]) begin
      lp_cs_lo_s34 <= {1'b0, lp_f2n_s33[31:0]} + {1'b0, lp_gp1_s33[31:0]};
    end
    if (pv[34]) begin
      lp_cs_s35 <= {
        lp_f2n_s33[63:32] + lp_gp1_s33[63:32] + {31'd0, lp_cs_lo_s34[32]}, lp_cs_lo_s34[31:0]
      };
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 35 to 43: carrier-to-code aiding. The 32 by 16 product is four
  // 16 by 8 partial products, summed in pairs and then as a split 48-bit add.

  reg [32:0] lp_dc_lo_s36;
  // The low byte falls away in the shift by 8
  /* verilator lint_off UNUSEDSIGNAL */
  reg [48:0] lp_dc_s37;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] lp_dcarr_s38;
  reg [24:0] lp_m0_lo_s39;
  reg [24:0] lp_m0_hi_s39;
  reg [23:0] lp_m1_lo_s39;
  reg [23:0] lp_m1_hi_s39;
  reg [32:0] lp_mlo_s40;
  reg [31:0] lp_mhi_s40;
  reg [32:0] lp_prod_lo_s41;
  reg [47:0] lp_prod_s42;
  reg [47:0] lp_aid_tag_s43[0:7];
  reg [47:0] lp_aid_s43;

  wire [31:0] carr_out_lo = lp_cs_s35[47:16];
  wire [15:0] carr_out_hi = lp_cs_s35[63:48];
  wire signed [40:0] dc_shift = lp_dc_s37[48:8];
  wire [15:0] aid_ratio = lp_pf_s38[7*32+:16];
  wire [4:0] aid_shift = lp_pf_s38[7*32+16+:5];
  wire [15:0] dcarr_low = lp_dcarr_s38[15:0];
  wire [15:0] dcarr_high = lp_dcarr_s38[31:16];
  wire [31:0] mhi_low = {lp_mhi_s40[15:0], 16'd0};
  wire [15:0] mhi_high = lp_mhi_s40[31:16];
  wire [15:0] mlo_high = {16{lp_mlo_s40[32]}};

  always @(posedge clk) begin
    if (pv[35]) begin
      lp_dc_lo_s36 <= {1'b0, carr_out_lo} + {1'b0, ~lp_seed_s35[31:0]} + 33'd1;
    end
    if (pv[36]) begin
      lp_dc_s37 <= {
        {carr_out_hi[15], carr_out_hi} + ~{lp_seed_s35[47], lp_seed_s35[47:32]}
            + {16'd0, lp_dc_lo_s36[32]},
        lp_dc_lo_s36[31:0]
      };
    end
    if (pv[37]) begin
      lp_dcarr_s38 <= (dc_shift > 41'sh0_7FFF_FFFF) ? 32'h7FFF_FFFF :
          (dc_shift < -41'sh0_8000_0000) ? 32'h8000_0000 : dc_shift[31:0];
    end
    if (pv[38]) begin
      lp_m0_lo_s39 <= $signed({1'b0, dcarr_low}) * $signed({1'b0, aid_ratio[7:0]});
      lp_m0_hi_s39 <= $signed({1'b0, dcarr_low}) * $signed(aid_ratio[15:8]);
      lp_m1_lo_s39 <= part_low(dcarr_high, aid_ratio);
      lp_m1_hi_s39 <= part_high(dcarr_high, aid_ratio);
    end
    if (pv[39]) begin
      lp_mlo_s40 <= {{8{lp_m0_lo_s39[24]}}, lp_m0_lo_s39} + {lp_m0_hi_s39, 8'd0};
      lp_mhi_s40 <= part_sum(lp_m1_lo_s39, lp_m1_hi_s39);
    end
    if (pv[40]) begin
      lp_prod_lo_s41 <= {1'b0, mhi_low} + {1'b0, lp_mlo_s40[31:0]};
    end
    if (pv[41]) begin
      lp_prod_s42 <= {mhi_high + mlo_high + {15'd0, lp_prod_lo_s41[32]}, lp_prod_lo_s41[31:0]};
    end
    if (pv[42]) begin
      lp_aid_s43 <= $signed(lp_prod_s42) >>> aid_shift;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 42 to 52: code filter

  reg [15:0] lp_ec_s43;
  reg [23:0] lp_md1_lo_s44;
  reg [23:0] lp_md1_hi_s44;
  reg [23:0] lp_md2_lo_s44;
  reg [23:0] lp_md2_hi_s44;
  reg [31:0] lp_md1_s45;
  reg [31:0] lp_md2_s45;
  reg [63:0] lp_gd1_s46;
  reg [63:0] lp_gd2_s46;
  reg [32:0] lp_cn_lo_s47;
  reg [63:0] lp_cn_tag_s48[0:7];
  reg [63:0] lp_cn_s48;
  reg [63:0] lp_cn_s59;
  reg [32:0] lp_cd_lo_s49;
  // The 16 fraction bits fall away in the rate
  /* verilator lint_off UNUSEDSIGNAL */
  reg [63:0] lp_cd_s50;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [32:0] lp_code_lo_s51;
  reg [48:0] lp_code_s52;
  reg [31:0] lp_code_out_s53;

  wire [15:0] kd1 = lp_pf_s38[160+:16];
  wire [15:0] kd2 = lp_pf_s38[192+:16];
  wire [4:0] sd1 = lp_pf_s38[176+:5];
  wire [4:0] sd2 = lp_pf_s38[208+:5];
  wire [31:0] cd_rate_lo = lp_cd_s50[47:16];
  wire [31:0] aid_lo = lp_aid_s43[31:0];
  wire [16:0] cd_rate_hi = {lp_cd_s50[63], lp_cd_s50[63:48]};
  wire [16:0] aid_hi = {lp_aid_tag_s43[t51][47], lp_aid_tag_s43[t51][47:32]};
  wire signed [48:0] code_sum = lp_code_s52;

  always @(posedge clk) begin
    if (pv[42]) begin
      lp_ec_s43 <= flt_ec;
    end
    if (pv[43]) begin
      lp_md1_lo_s44 <= part_low(lp_ec_s43, kd1);
      lp_md1_hi_s44 <= part_high(lp_ec_s43, kd1);
      lp_md2_lo_s44 <= part_low(lp_ec_s43, kd2);
      lp_md2_hi_s44 <= part_high(lp_ec_s43, kd2);
    end
    if (pv[44]) begin
      lp_md1_s45 <= part_sum(lp_md1_lo_s44, lp_md1_hi_s44);
      lp_md2_s45 <= part_sum(lp_md2_lo_s44, lp_md2_hi_s44);
    end
    if (pv[45]) begin
      lp_gd1_s46 <= gain_term(lp_md1_s45, sd1);
      lp_gd2_s46 <= gain_term(lp_md2_s45, sd2);
    end
    if (pv[46]) begin
      lp_cn_lo_s47 <= {1'b0, lp_c_s46[31:0]} + {1'b0, lp_gd2_s46[31:0]};
    end
    if (pv[47]) begin
      lp_cn_s48 <= {
        lp_c_s46[63:32] + lp_gd2_s46[63:32] + {31'd0, lp_cn_lo_s47[32]}, lp_cn_lo_s47[31:0]
      };
    end
    if (pv[48]) begin
      lp_cd_lo_s49 <= {1'b0, lp_cn_s48[31:0]} + {1'b0, lp_gd1_s46[31:0]};
    end
    if (pv[49]) begin
      lp_cd_s50 <= {
        lp_cn_s48[63:32] + lp_gd1_s46[63:32] + {31'd0, lp_cd_lo_s49[32]}, lp_cd_lo_s49[31:0]
      };
    end
    if (pv[50]) begin
      lp_code_lo_s51 <= {1'b0, cd_rate_lo} + {1'b0, aid_lo};
    end
    if (pv[51]) begin
      lp_code_s52 <= {cd_rate_hi + aid_hi + {16'd0, lp_code_lo_s51[32]}, lp_code_lo_s51[31:0]};
    end
    if (pv[52]) begin
      lp_code_out_s53 <= (code_sum < 0) ? 32'd0 :
          (code_sum > 49'sh0_0000_7FFF_FFFF) ? CODE_RATE_MAX : code_sum[31:0];
    end
  end

  assign flt_carr_out = lp_cs_s59[63:16];
  assign flt_code_out = lp_code_out_s53;
  assign flt_f1_next  = lp_f1n_s59;
  assign flt_f2_next  = lp_f2n_s59;
  assign flt_c_next   = lp_cn_s59;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (pv[4]) begin
      lp_f1_tag_s4[tag_d[4]] <= lp_f1_s4;
    end
    if (pv[23]) begin
      lp_f1_s24 <= lp_f1_tag_s4[tag_d[23]];
    end
    if (pv[4]) begin
      lp_f2_tag_s4[tag_d[4]] <= lp_f2_s4;
    end
    if (pv[23]) begin
      lp_f2_s24 <= lp_f2_tag_s4[tag_d[23]];
    end
    if (pv[4]) begin
      lp_c_tag_s4[tag_d[4]] <= lp_c_s4;
    end
    if (pv[45]) begin
      lp_c_s46 <= lp_c_tag_s4[tag_d[45]];
    end
    if (pv[4]) begin
      lp_seed_tag_s4[tag_d[4]] <= lp_seed_s4;
    end
    if (pv[34]) begin
      lp_seed_s35 <= lp_seed_tag_s4[tag_d[34]];
    end
    if (pv[4]) begin
      lp_pf_tag_s4[tag_d[4]] <= lp_pf_s4;
    end
    if (pv[20]) begin
      lp_pf_s21 <= lp_pf_tag_s4[tag_d[20]];
    end
    if (pv[37]) begin
      lp_pf_s38 <= lp_pf_tag_s4[tag_d[37]];
    end
    if (pv[24]) begin
      lp_gp1_tag_s24[tag_d[24]] <= lp_gp1_s24;
    end
    if (pv[32]) begin
      lp_gp1_s33 <= lp_gp1_tag_s24[tag_d[32]];
    end
    if (pv[31]) begin
      lp_f1n_tag_s31[tag_d[31]] <= lp_f1n_s31;
    end
    if (pv[58]) begin
      lp_f1n_s59 <= lp_f1n_tag_s31[tag_d[58]];
    end
    if (pv[33]) begin
      lp_f2n_tag_s33[tag_d[33]] <= lp_f2n_s33;
    end
    if (pv[58]) begin
      lp_f2n_s59 <= lp_f2n_tag_s33[tag_d[58]];
    end
    if (pv[35]) begin
      lp_cs_tag_s35[tag_d[35]] <= lp_cs_s35;
    end
    if (pv[58]) begin
      lp_cs_s59 <= lp_cs_tag_s35[tag_d[58]];
    end
    if (pv[43]) begin
      lp_aid_tag_s43[tag_d[43]] <= lp_aid_s43;
    end
    if (pv[48]) begin
      lp_cn_tag_s48[tag_d[48]] <= lp_cn_s48;
    end
    if (pv[58]) begin
      lp_cn_s59 <= lp_cn_tag_s48[tag_d[58]];
    end
  end

endmodule
