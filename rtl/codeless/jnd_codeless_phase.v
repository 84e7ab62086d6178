// Phase arithmetic of the codeless monitor's front end. From the snapshot of
// one sample it forms the prompt chip phase PP, the carrier phase of this
// sample and of the next one, and the wiped-off sample, in steps 1 to 7 of the
// sample window and step 0 of the next. Every 48-bit add is split into 24-bit
// halves and the ratio products into 16 by 4 parts, to keep one add or one
// small multiply per cycle.
module jnd_codeless_phase (
    clk,
    rst_n,
    mon_step,
    mon_chip_ratio_s1,
    mon_carr_ratio_s1,
    tap_phase,
    tap_rate,
    tap_chip,
    tap_frac,
    mon_si_s1,
    mon_sq_s1,
    mon_blank_s1,
    mon_start_q,
    mon_apply_s3,
    upd_tau,
    upd_rate,
    upd_step,
    inf_code_offset,
    inf_carr_offset,
    mon_pp_s8,
    mon_wi_s8,
    mon_wq_s8,
    mon_phi_next
);

  `include "jnd_defs.vh"

  input wire clk;
  input wire rst_n;

  // Step of the sample window, 0 in the snapshot cycle
  input wire [2:0] mon_step;

  // Snapshot of the sample
  input wire [15:0] mon_chip_ratio_s1;
  input wire [15:0] mon_carr_ratio_s1;
  input wire [CARR_PHASE_W-1:0] tap_phase;
  input wire [CARR_RATE_W-1:0] tap_rate;
  input wire [11:0] tap_chip;
  input wire [CODE_FRAC_W-1:0] tap_frac;
  input wire [CS_W-1:0] mon_si_s1;
  input wire [CS_W-1:0] mon_sq_s1;
  input wire mon_blank_s1;

  // Decisions of the sample, the pending update and the settings in force
  input wire mon_start_q;
  input wire mon_apply_s3;
  input wire [31:0] upd_tau;
  input wire [47:0] upd_rate;
  input wire [47:0] upd_step;
  input wire [31:0] inf_code_offset;
  input wire [31:0] inf_carr_offset;

  output reg [31:0] mon_pp_s8;
  output reg [WIPE_W-1:0] mon_wi_s8;
  output reg [WIPE_W-1:0] mon_wq_s8;
  output reg [47:0] mon_phi_next;


  // Partial products of the chip and carrier ratios (step 1)
  // Products of the ratios, each from four 16 by 4 parts (one ratio nibble
  // each) in step 1, pairs of parts added in step 2 and the pairs in step 3,
  // because a wider product per cycle misses the clock
  function [19:0] part_unsigned;
    input [15:0] operand;
    input [3:0] nibble;
    begin
      part_unsigned = operand * nibble;
    end
  endfunction

  function signed [20:0] part_signed;
    input [15:0] operand;
    input [3:0] nibble;
    begin
      part_signed = $signed(operand) * $signed({1'b0, nibble});
    end
  endfunction

  reg        [19:0] mon_chip0_part_s2[0:3];
  reg        [19:0] mon_chip1_part_s2[0:3];
  reg        [11:0] mon_chip2_s2;
  reg        [19:0] mon_carr0_part_s2[0:3];
  reg        [19:0] mon_carr1_part_s2[0:3];
  reg signed [20:0] mon_carr2_part_s2[0:3];
  integer           nib;

  always @(posedge clk) begin
    if (mon_step == 3'd1) begin
      for (nib = 0; nib < 4; nib = nib + 1) begin
        mon_chip0_part_s2[nib] <= part_unsigned(tap_frac[15:0], mon_chip_ratio_s1[4*nib+:4]);
        mon_chip1_part_s2[nib] <= part_unsigned(tap_frac[31:16], mon_chip_ratio_s1[4*nib+:4]);
        mon_carr0_part_s2[nib] <= part_unsigned(tap_rate[15:0], mon_carr_ratio_s1[4*nib+:4]);
        mon_carr1_part_s2[nib] <= part_unsigned(tap_rate[31:16], mon_carr_ratio_s1[4*nib+:4]);
        mon_carr2_part_s2[nib] <= part_signed(tap_rate[47:32], mon_carr_ratio_s1[4*nib+:4]);
      end
      mon_chip2_s2 <= tap_chip[11:0] * mon_chip_ratio_s1[11:0];
    end
  end

  reg        [23:0] mon_chip0_pair_s3[0:1];
  reg        [23:0] mon_chip1_pair_s3[0:1];
  reg        [11:0] mon_chip2_s3;
  reg        [23:0] mon_carr0_pair_s3[0:1];
  reg        [23:0] mon_carr1_pair_s3[0:1];
  reg signed [24:0] mon_carr2_pair_s3[0:1];
  integer           pair;

  always @(posedge clk) begin
    if (mon_step == 3'd2) begin
      for (pair = 0; pair < 2; pair = pair + 1) begin
        mon_chip0_pair_s3[pair] <= {4'd0, mon_chip0_part_s2[2*pair]} + {mon_chip0_part_s2[2*pair+1], 4'd0};
        mon_chip1_pair_s3[pair] <= {4'd0, mon_chip1_part_s2[2*pair]} + {mon_chip1_part_s2[2*pair+1], 4'd0};
        mon_carr0_pair_s3[pair] <= {4'd0, mon_carr0_part_s2[2*pair]} + {mon_carr0_part_s2[2*pair+1], 4'd0};
        mon_carr1_pair_s3[pair] <= {4'd0, mon_carr1_part_s2[2*pair]} + {mon_carr1_part_s2[2*pair+1], 4'd0};
        mon_carr2_pair_s3[pair] <= {{4{mon_carr2_part_s2[2*pair][20]}}, mon_carr2_part_s2[2*pair]} +
            {mon_carr2_part_s2[2*pair+1], 4'd0};
      end
      mon_chip2_s3 <= mon_chip2_s2;
    end
  end

  // Bits below the result and above 2^32 (chip) or 2^48 (carrier) fall away
  /* verilator lint_off UNUSEDSIGNAL */
  reg        [31:0] mon_chip_pp0_s4;
  reg        [31:0] mon_chip_pp1_s4;
  reg        [31:0] mon_carr_pp0_s4;
  reg signed [32:0] mon_carr_pp2_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg        [11:0] mon_chip_pp2_s4;
  reg        [31:0] mon_carr_pp1_s4;

  always @(posedge clk) begin
    if (mon_step == 3'd3) begin
      mon_chip_pp0_s4 <= {8'd0, mon_chip0_pair_s3[0]} + {mon_chip0_pair_s3[1], 8'd0};
      mon_chip_pp1_s4 <= {8'd0, mon_chip1_pair_s3[0]} + {mon_chip1_pair_s3[1], 8'd0};
      mon_chip_pp2_s4 <= mon_chip2_s3;
      mon_carr_pp0_s4 <= {8'd0, mon_carr0_pair_s3[0]} + {mon_carr0_pair_s3[1], 8'd0};
      mon_carr_pp1_s4 <= {8'd0, mon_carr1_pair_s3[0]} + {mon_carr1_pair_s3[1], 8'd0};
      mon_carr_pp2_s4 <= {{8{mon_carr2_pair_s3[0][24]}}, mon_carr2_pair_s3[0]} + {mon_carr2_pair_s3[1], 8'd0};
    end
  end

  // Loop corrections in force, and those this sample uses
  reg [31:0] tau_inf;
  reg [47:0] rate_inf;
  reg [31:0] mon_tau_use_s4;
  reg [47:0] mon_rate_use_s4;

  always @(posedge clk) begin
    if (mon_step == 3'd3) begin
      mon_tau_use_s4  <= mon_apply_s3 ? upd_tau : (mon_start_q ? 32'd0 : tau_inf);
      mon_rate_use_s4 <= mon_apply_s3 ? upd_rate : (mon_start_q ? 48'd0 : rate_inf);
    end
  end

  // Chip phase: F = (pp0 >> 12) + (pp1 << 4) + (pp2 << 20), then the offsets
  reg [31:0] mon_f_part_s5;
  reg [31:0] mon_f_s6;
  reg [31:0] mon_pp_part_s7;

  always @(posedge clk) begin
    case (mon_step)
      3'd4: mon_f_part_s5 <= {12'd0, mon_chip_pp0_s4[31:12]} + {mon_chip_pp1_s4[27:0], 4'd0};
      3'd5: mon_f_s6 <= mon_f_part_s5 + {mon_chip_pp2_s4, 20'd0};
      3'd6: mon_pp_part_s7 <= mon_f_s6 + inf_code_offset;
      3'd7: mon_pp_s8 <= mon_pp_part_s7 + mon_tau_use_s4;
      default: ;
    endcase
  end

  // Scaled aiding rate: RS = (pp0 >> 15) + (pp1 << 1) + (pp2 << 17) mod 2^48,
  // added in 24-bit halves, then the PLL's rate correction
  wire [47:0] mon_rs_term0 = {31'd0, mon_carr_pp0_s4[31:15]};
  wire [47:0] mon_rs_term1 = {15'd0, mon_carr_pp1_s4, 1'b0};
  wire [47:0] mon_rs_term2 = {mon_carr_pp2_s4[30:0], 17'd0};
  reg  [24:0] mon_rs_a_lo_s5;
  reg  [23:0] mon_rs_a_hi_s6;
  reg  [24:0] mon_rs_lo_s6;
  reg  [23:0] mon_rs_hi_s7;
  reg  [24:0] mon_adv_lo_s7;
  reg  [23:0] mon_adv_hi_s8;

  always @(posedge clk) begin
    case (mon_step)
      3'd4: mon_rs_a_lo_s5 <= {1'b0, mon_rs_term0[23:0]} + {1'b0, mon_rs_term1[23:0]};
      3'd5: begin
        mon_rs_a_hi_s6 <= mon_rs_term0[47:24] + mon_rs_term1[47:24] + {23'd0, mon_rs_a_lo_s5[24]};
        mon_rs_lo_s6   <= {1'b0, mon_rs_a_lo_s5[23:0]} + {1'b0, mon_rs_term2[23:0]};
      end
      3'd6: begin
        mon_rs_hi_s7  <= mon_rs_a_hi_s6 + mon_rs_term2[47:24] + {23'd0, mon_rs_lo_s6[24]};
        mon_adv_lo_s7 <= {1'b0, mon_rs_lo_s6[23:0]} + {1'b0, mon_rate_use_s4[23:0]};
      end
      3'd7: mon_adv_hi_s8 <= mon_rs_hi_s7 + mon_rate_use_s4[47:24] + {23'd0, mon_adv_lo_s7[24]};
      default: ;
    endcase
  end

  // Carrier phase of this sample, and of the next one, which is finished in
  // step 0 of the next sample's window
  reg [24:0] mon_phi_lo_s4;
  reg [23:0] mon_phi_hi_s5;
  reg [24:0] mon_nx_lo_s8;

  wire [47:0] mon_phi_base = mon_start_q ? tap_phase : mon_phi_next;
  wire [47:0] mon_phi_add = mon_start_q ? {inf_carr_offset, 16'd0} : (mon_apply_s3 ? upd_step : 48'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mon_phi_next <= 48'd0;
      tau_inf      <= 32'd0;
      rate_inf     <= 48'd0;
    end else begin
      case (mon_step)
        3'd4: begin
          tau_inf  <= mon_tau_use_s4;
          rate_inf <= mon_rate_use_s4;
        end
        3'd0: begin
          mon_phi_next[23:0]  <= mon_nx_lo_s8[23:0];
          mon_phi_next[47:24] <= mon_phi_hi_s5 + mon_adv_hi_s8 + {23'd0, mon_nx_lo_s8[24]};
        end
        default: ;
      endcase
    end
  end

  always @(posedge clk) begin
    case (mon_step)
      3'd3: mon_phi_lo_s4 <= {1'b0, mon_phi_base[23:0]} + {1'b0, mon_phi_add[23:0]};
      3'd4: mon_phi_hi_s5 <= mon_phi_base[47:24] + mon_phi_add[47:24] + {23'd0, mon_phi_lo_s4[24]};
      3'd7: mon_nx_lo_s8 <= {1'b0, mon_phi_lo_s4[23:0]} + {1'b0, mon_adv_lo_s7[23:0]};
      default: ;
    endcase
  end

  // Wipe-off with the shared local-oscillator table
  wire [LO_INDEX_W-1:0] mon_lo_index = mon_phi_hi_s5[23:19];
  wire [  LO_AMP_W-1:0] mon_lo_cos;
  wire [  LO_AMP_W-1:0] mon_lo_sin;

  jnd_engine_lo u_lo (
      .lo_index(mon_lo_index),
      .lo_cos  (mon_lo_cos),
      .lo_sin  (mon_lo_sin)
  );

  reg signed [LO_AMP_W-1:0] mon_lo_c_s6;
  reg signed [LO_AMP_W-1:0] mon_lo_s_s6;
  reg signed [  WIPE_W-1:0] mon_ic_s7;
  reg signed [  WIPE_W-1:0] mon_qs_s7;
  reg signed [  WIPE_W-1:0] mon_qc_s7;
  reg signed [  WIPE_W-1:0] mon_is_s7;

  always @(posedge clk) begin
    case (mon_step)
      3'd5: begin
        mon_lo_c_s6 <= mon_lo_cos;
        mon_lo_s_s6 <= mon_lo_sin;
      end
      3'd6: begin
        mon_ic_s7 <= $signed(mon_si_s1) * mon_lo_c_s6;
        mon_qs_s7 <= $signed(mon_sq_s1) * mon_lo_s_s6;
        mon_qc_s7 <= $signed(mon_sq_s1) * mon_lo_c_s6;
        mon_is_s7 <= $signed(mon_si_s1) * mon_lo_s_s6;
      end
      3'd7: begin
        mon_wi_s8 <= mon_blank_s1 ? {WIPE_W{1'b0}} : mon_ic_s7 + mon_qs_s7;
        mon_wq_s8 <= mon_blank_s1 ? {WIPE_W{1'b0}} : mon_qc_s7 - mon_is_s7;
      end
      default: ;
    endcase
  end

endmodule
