// Lock statistics and C/N0 of one issue, cycles 3 to 26 after it.
// Narrow-band difference and power, mean amplitude and power are filtered per
// channel. The PLL lock test compares them by multiplication, and C/N0 is the
// difference of two table logarithms, so neither needs a divider.
module jnd_loop_lock (
    input  wire         clk,
    // Issue valid and tag of every cycle, of which each unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 59:0] pv,
    input  wire [179:0] tag_flat,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 31:0] lock_ld,
    input  wire [ 31:0] lock_lp,
    input  wire [ 31:0] lock_ca,
    input  wire [ 31:0] lock_cw,
    input  wire [ 31:0] lock_pll_word,
    input  wire [ 31:0] lock_cn0_word,
    input  wire [  4:0] lock_len,
    input  wire [ 15:0] lock_i16,
    input  wire [ 15:0] lock_q16,
    output wire         lock_pll_ind,
    output wire [  7:0] lock_cn0,
    output wire [ 31:0] lock_ld_next,
    output wire [ 31:0] lock_lp_next,
    output wire [ 31:0] lock_ca_next,
    output wire [ 31:0] lock_cw_next
);

  wire [2:0] tag_d[0:59];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 60; tag_index = tag_index + 1) begin : g_tag
      assign tag_d[tag_index] = tag_flat[tag_index*3+:3];
    end
  endgenerate

  // Tag of the issue in each cycle

  function [4:0] top_bit;
    input [31:0] value;
    integer index;
    begin
      top_bit = 5'd0;
      for (index = 0; index < 32; index = index + 1) begin
        if (value[index]) begin
          top_bit = index[4:0];
        end
      end
    end
  endfunction

  // Five bits below the top set bit
  /* verilator lint_off UNUSEDSIGNAL */
  function [4:0] mantissa;
    input [31:0] value;
    input [4:0] top;
    reg [31:0] normal;
    begin
      normal   = value << (5'd31 - top);
      mantissa = normal[30:26];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function [9:0] db_table;
    input [4:0] index5;
    begin
      case (index5)
        5'd0: db_table = 10'd17;
        5'd1: db_table = 10'd51;
        5'd2: db_table = 10'd84;
        5'd3: db_table = 10'd115;
        5'd4: db_table = 10'd146;
        5'd5: db_table = 10'd176;
        5'd6: db_table = 10'd206;
        5'd7: db_table = 10'd234;
        5'd8: db_table = 10'd262;
        5'd9: db_table = 10'd289;
        5'd10: db_table = 10'd315;
        5'd11: db_table = 10'd341;
        5'd12: db_table = 10'd367;
        5'd13: db_table = 10'd391;
        5'd14: db_table = 10'd415;
        5'd15: db_table = 10'd439;
        5'd16: db_table = 10'd462;
        5'd17: db_table = 10'd485;
        5'd18: db_table = 10'd507;
        5'd19: db_table = 10'd529;
        5'd20: db_table = 10'd550;
        5'd21: db_table = 10'd571;
        5'd22: db_table = 10'd592;
        5'd23: db_table = 10'd612;
        5'd24: db_table = 10'd632;
        5'd25: db_table = 10'd652;
        5'd26: db_table = 10'd671;
        5'd27: db_table = 10'd690;
        5'd28: db_table = 10'd708;
        5'd29: db_table = 10'd726;
        5'd30: db_table = 10'd744;
        default: db_table = 10'd762;
      endcase
    end
  endfunction

  function [11:0] len_db;
    input [4:0] length;
    begin
      case (length)
        5'd2: len_db = 12'd771;
        5'd3: len_db = 12'd1221;
        5'd4: len_db = 12'd1541;
        5'd5: len_db = 12'd1789;
        5'd6: len_db = 12'd1992;
        5'd7: len_db = 12'd2163;
        5'd8: len_db = 12'd2312;
        5'd9: len_db = 12'd2443;
        5'd10: len_db = 12'd2560;
        5'd11: len_db = 12'd2666;
        5'd12: len_db = 12'd2763;
        5'd13: len_db = 12'd2852;
        5'd14: len_db = 12'd2934;
        5'd15: len_db = 12'd3011;
        5'd16: len_db = 12'd3083;
        5'd17: len_db = 12'd3150;
        5'd18: len_db = 12'd3213;
        5'd19: len_db = 12'd3274;
        5'd20: len_db = 12'd3331;
        default: len_db = 12'd0;
      endcase
    end
  endfunction

  // Signed 16 by 16 product from two partial products
  // Each partial product reads one byte of its right operand
  /* verilator lint_off UNUSEDSIGNAL */
  function [23:0] part_low;
    input [15:0] left;
    input [15:0] right;
    begin
      part_low = $signed(left) * $signed({1'b0, right[7:0]});
    end
  endfunction

  function [23:0] part_high;
    input [15:0] left;
    input [15:0] right;
    begin
      part_high = $signed(left) * $signed(right[15:8]);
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

  // Inputs of the issue
  reg [31:0] lp_ld_s4;
  reg [31:0] lp_lpw_s4;
  reg [31:0] lp_ca_s4;
  reg [31:0] lp_cw_s4;
  // Bits 31 to 20 of the lock word are not used by the loop
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] lp_pll_word_s4;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [31:0] lp_cn0_word_tag_s4[0:7];
  reg [31:0] lp_cn0_word_s4;
  // Only the offset field is read here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [31:0] lp_cn0_word_s19;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] lp_len_tag_s4[0:7];
  reg [4:0] lp_len_s4;
  reg [4:0] lp_len_s20;
  reg [15:0] lp_i16_s6;
  reg [23:0] lp_ii_lo_s6;
  reg [23:0] lp_ii_hi_s6;
  reg [23:0] lp_qq_lo_s6;
  reg [23:0] lp_qq_hi_s6;
  reg [31:0] lp_ii_s7;
  reg [31:0] lp_qq_s7;
  reg [31:0] lp_nbd_s8;
  reg [31:0] lp_nbp_s8;

  always @(posedge clk) begin
    if (pv[3]) begin
      lp_ld_s4       <= lock_ld;
      lp_lpw_s4      <= lock_lp;
      lp_ca_s4       <= lock_ca;
      lp_cw_s4       <= lock_cw;
      lp_pll_word_s4 <= lock_pll_word;
      lp_cn0_word_s4 <= lock_cn0_word;
      lp_len_s4      <= lock_len;
    end
    if (pv[5]) begin
      lp_i16_s6   <= lock_i16;
      lp_ii_lo_s6 <= part_low(lock_i16, lock_i16);
      lp_ii_hi_s6 <= part_high(lock_i16, lock_i16);
      lp_qq_lo_s6 <= part_low(lock_q16, lock_q16);
      lp_qq_hi_s6 <= part_high(lock_q16, lock_q16);
    end
    if (pv[6]) begin
      lp_ii_s7 <= part_sum(lp_ii_lo_s6, lp_ii_hi_s6);
      lp_qq_s7 <= part_sum(lp_qq_lo_s6, lp_qq_hi_s6);
    end
    if (pv[7]) begin
      lp_nbd_s8 <= lp_ii_s7 - lp_qq_s7;
      lp_nbp_s8 <= lp_ii_s7 + lp_qq_s7;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 8 to 10: lock and C/N0 filters
  reg [31:0] lp_dld_s9;
  reg [31:0] lp_dlp_s9;
  reg [31:0] lp_dca_s9;
  reg [31:0] lp_dcw_s9;
  reg [31:0] lp_sld_s10;
  reg [31:0] lp_slp_s10;
  reg [31:0] lp_sca_s10;
  reg [31:0] lp_scw_s10;
  reg [31:0] lp_ldn_tag_s11[0:7];
  reg [31:0] lp_ldn_s11;
  reg [31:0] lp_ldn_s59;
  reg [31:0] lp_lpn_tag_s11[0:7];
  reg [31:0] lp_lpn_s11;
  reg [31:0] lp_lpn_s59;
  reg [31:0] lp_can_tag_s11[0:7];
  reg [31:0] lp_can_s11;
  reg [31:0] lp_can_s59;
  reg [31:0] lp_cwn_tag_s11[0:7];
  reg [31:0] lp_cwn_s11;
  reg [31:0] lp_cwn_s59;

  wire [15:0] abs_i16 = lp_i16_s6[15] ? (~lp_i16_s6 + 16'd1) : lp_i16_s6;
  wire [3:0] lock_k = lp_pll_word_s4[16+:4];
  wire [3:0] cn0_k = lp_cn0_word_s4[16+:4];
  always @(posedge clk) begin
    if (pv[8]) begin
      lp_dld_s9 <= lp_nbd_s8 - lp_ld_s4;
      lp_dlp_s9 <= lp_nbp_s8 - lp_lpw_s4;
      lp_dca_s9 <= {8'd0, abs_i16, 8'd0} - lp_ca_s4;
      lp_dcw_s9 <= lp_nbp_s8 - lp_cw_s4;
    end
    if (pv[9]) begin
      lp_sld_s10 <= $signed(lp_dld_s9) >>> lock_k;
      lp_slp_s10 <= $signed(lp_dlp_s9) >>> lock_k;
      lp_sca_s10 <= $signed(lp_dca_s9) >>> cn0_k;
      lp_scw_s10 <= $signed(lp_dcw_s9) >>> cn0_k;
    end
    if (pv[10]) begin
      lp_ldn_s11 <= lp_ld_s4 + lp_sld_s10;
      lp_lpn_s11 <= lp_lpw_s4 + lp_slp_s10;
      lp_can_s11 <= lp_ca_s4 + lp_sca_s10;
      lp_cwn_s11 <= lp_cw_s4 + lp_scw_s10;
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 11 to 22: PLL lock indicator and C/N0

  reg [23:0] lp_thr_lo_s12;
  reg [23:0] lp_thr_hi_s12;
  reg [31:0] lp_thr_s13;
  reg [23:0] lp_ps_lo_s12;
  reg [23:0] lp_ps_hi_s12;
  reg [31:0] lp_ps_s13;
  reg lp_pll_ind_tag_s14[0:7];
  reg lp_pll_ind_s14;
  reg lp_pll_ind_s26;
  reg [32:0] lp_pn_raw_s14;
  reg [31:0] lp_pn_s15;
  reg [31:0] lp_psm_s15;
  reg [4:0] lp_e_ps_s16;
  reg [4:0] lp_e_pn_s16;
  reg [4:0] lp_m_ps_s17;
  reg [4:0] lp_m_pn_s17;
  reg [14:0] lp_e771_ps_s17;
  reg [14:0] lp_e771_pn_s17;
  reg [15:0] lp_db_ps_s18;
  reg [15:0] lp_db_pn_s18;
  reg [19:0] lp_cdiff_s19;
  reg [19:0] lp_coff_s20;
  reg [19:0] lp_clen_s21;
  reg [19:0] lp_cround_s22;
  reg [7:0] lp_cn0_s23;

  wire [15:0] pll_thr = lp_pll_word_s4[0+:16];
  wire [15:0] lp_scaled = lp_lpn_s11[30:15];
  wire [15:0] ca_amp = lp_can_s11[23:8];
  wire signed [33:0] ld_scaled = {{2{lp_ldn_s11[31]}}, lp_ldn_s11[31:15], 15'd0} <<< 1;
  wire [31:0] pn_in = lp_pn_s15;
  wire [31:0] ps_in = lp_psm_s15;
  wire [15:0] cn0_offset = lp_cn0_word_s19[0+:16];
  wire signed [19:0] cround_shift = $signed(lp_cround_s22) >>> 6;

  always @(posedge clk) begin
    if (pv[11]) begin
      lp_thr_lo_s12 <= pll_thr * lp_scaled[7:0];
      lp_thr_hi_s12 <= pll_thr * lp_scaled[15:8];
      lp_ps_lo_s12  <= ca_amp * ca_amp[7:0];
      lp_ps_hi_s12  <= ca_amp * ca_amp[15:8];
    end
    if (pv[12]) begin
      lp_thr_s13 <= {8'd0, lp_thr_lo_s12} + {lp_thr_hi_s12, 8'd0};
      lp_ps_s13  <= {8'd0, lp_ps_lo_s12} + {lp_ps_hi_s12, 8'd0};
    end
    if (pv[13]) begin
      lp_pll_ind_s14 <= ld_scaled > $signed({2'b00, lp_thr_s13});
      lp_pn_raw_s14  <= {lp_cwn_s11[31], lp_cwn_s11} - {1'b0, lp_ps_s13};
    end
    if (pv[14]) begin
      lp_pn_s15  <= ($signed(lp_pn_raw_s14) < 33'sd1) ? 32'd1 : lp_pn_raw_s14[31:0];
      lp_psm_s15 <= (lp_ps_s13 == 32'd0) ? 32'd1 : lp_ps_s13;
    end
    if (pv[15]) begin
      lp_e_ps_s16 <= top_bit(ps_in);
      lp_e_pn_s16 <= top_bit(pn_in);
    end
    if (pv[16]) begin
      lp_m_ps_s17    <= mantissa(lp_psm_s15, lp_e_ps_s16);
      lp_m_pn_s17    <= mantissa(lp_pn_s15, lp_e_pn_s16);
      lp_e771_ps_s17 <= lp_e_ps_s16 * 10'd771;
      lp_e771_pn_s17 <= lp_e_pn_s16 * 10'd771;
    end
    if (pv[17]) begin
      lp_db_ps_s18 <= {1'b0, lp_e771_ps_s17} + {6'd0, db_table(lp_m_ps_s17)};
      lp_db_pn_s18 <= {1'b0, lp_e771_pn_s17} + {6'd0, db_table(lp_m_pn_s17)};
    end
    if (pv[18]) begin
      lp_cdiff_s19 <= {4'd0, lp_db_ps_s18} - {4'd0, lp_db_pn_s18};
    end
    if (pv[19]) begin
      lp_coff_s20 <= lp_cdiff_s19 + {{4{cn0_offset[15]}}, cn0_offset};
    end
    if (pv[20]) begin
      lp_clen_s21 <= lp_coff_s20 - {8'd0, len_db(lp_len_s20)};
    end
    if (pv[21]) begin
      lp_cround_s22 <= lp_clen_s21 + 20'd32;
    end
    if (pv[22]) begin
      lp_cn0_s23 <= (cround_shift < 0) ? 8'd0 : (cround_shift > 20'sd255) ? 8'd255 : cround_shift[7:0];
    end
  end

  assign lock_pll_ind = lp_pll_ind_s26;
  assign lock_cn0     = lp_cn0_s23;
  assign lock_ld_next = lp_ldn_s59;
  assign lock_lp_next = lp_lpn_s59;
  assign lock_ca_next = lp_can_s59;
  assign lock_cw_next = lp_cwn_s59;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (pv[4]) begin
      lp_cn0_word_tag_s4[tag_d[4]] <= lp_cn0_word_s4;
    end
    if (pv[18]) begin
      lp_cn0_word_s19 <= lp_cn0_word_tag_s4[tag_d[18]];
    end
    if (pv[4]) begin
      lp_len_tag_s4[tag_d[4]] <= lp_len_s4;
    end
    if (pv[19]) begin
      lp_len_s20 <= lp_len_tag_s4[tag_d[19]];
    end
    if (pv[11]) begin
      lp_ldn_tag_s11[tag_d[11]] <= lp_ldn_s11;
    end
    if (pv[58]) begin
      lp_ldn_s59 <= lp_ldn_tag_s11[tag_d[58]];
    end
    if (pv[11]) begin
      lp_lpn_tag_s11[tag_d[11]] <= lp_lpn_s11;
    end
    if (pv[58]) begin
      lp_lpn_s59 <= lp_lpn_tag_s11[tag_d[58]];
    end
    if (pv[11]) begin
      lp_can_tag_s11[tag_d[11]] <= lp_can_s11;
    end
    if (pv[58]) begin
      lp_can_s59 <= lp_can_tag_s11[tag_d[58]];
    end
    if (pv[11]) begin
      lp_cwn_tag_s11[tag_d[11]] <= lp_cwn_s11;
    end
    if (pv[58]) begin
      lp_cwn_s59 <= lp_cwn_tag_s11[tag_d[58]];
    end
    if (pv[14]) begin
      lp_pll_ind_tag_s14[tag_d[14]] <= lp_pll_ind_s14;
    end
    if (pv[25]) begin
      lp_pll_ind_s26 <= lp_pll_ind_tag_s14[tag_d[25]];
    end
  end

endmodule
