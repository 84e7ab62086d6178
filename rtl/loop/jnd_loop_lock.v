// Lock statistics and C/N0 of one issue, cycles 3 to 26 after it, held for
// the ladder in cycle 43 and the state write in cycle 99.
// Narrow-band difference and power, mean amplitude and power are filtered per
// channel. The PLL lock test compares them by multiplication, and C/N0 is the
// difference of two table logarithms, so neither needs a divider.
module jnd_loop_lock (
    input  wire         clk,
    // Issue valid and tag of every cycle, of which each unit reads its own
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 99:0] lock_valid,
    input  wire [399:0] lock_tag_flat,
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

  // Arrays read more than 64 cycles after their write have 16 entries and take
  // the whole four-bit tag, the others take its low three bits
  wire [3:0] lock_tag16[0:99];
  wire [2:0] lock_tag8 [0:99];
  genvar tag_index;
  generate
    for (tag_index = 0; tag_index < 100; tag_index = tag_index + 1) begin : g_tag
      assign lock_tag16[tag_index] = lock_tag_flat[tag_index*4+:4];
      assign lock_tag8[tag_index]  = lock_tag_flat[tag_index*4+:3];
    end
  endgenerate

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

  // Unsigned 16 by 4 product. The 16 by 16 products of the lock test take four
  // of these and two cycles of sums, since a 16 by 8 product in one cycle
  // missed the clock at the slow corner.
  function [19:0] nibble_product;
    input [15:0] value;
    input [3:0] nibble;
    begin
      nibble_product = value * nibble;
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

  // Signed 16 by 16 product in three cycles: four 16 by 4 nibble products,
  // their sums per byte, and the sum of the two bytes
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

  // 32-bit sum in two carry-selected halves, to keep the carry from rippling
  // through 32 bits in one cycle
  function [31:0] select_add;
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
      select_add = {low[16] ? high_carry : high, low[15:0]};
    end
  endfunction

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
  reg [31:0] lp_cn0_word_s22;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [4:0] lp_len_tag_s4[0:7];
  reg [4:0] lp_len_s4;
  reg [4:0] lp_len_s23;
  reg [15:0] lp_i16_s6;
  reg [79:0] lp_ii_nib_s6;
  reg [79:0] lp_qq_nib_s6;
  reg [23:0] lp_ii_lo_s7;
  reg [23:0] lp_ii_hi_s7;
  reg [23:0] lp_qq_lo_s7;
  reg [23:0] lp_qq_hi_s7;
  reg [31:0] lp_ii_s8;
  reg [31:0] lp_qq_s8;
  reg [31:0] lp_nbd_s9;
  reg [31:0] lp_nbp_s9;

  always @(posedge clk) begin
    if (lock_valid[3]) begin
      lp_ld_s4       <= lock_ld;
      lp_lpw_s4      <= lock_lp;
      lp_ca_s4       <= lock_ca;
      lp_cw_s4       <= lock_cw;
      lp_pll_word_s4 <= lock_pll_word;
      lp_cn0_word_s4 <= lock_cn0_word;
      lp_len_s4      <= lock_len;
    end
    if (lock_valid[5]) begin
      lp_i16_s6    <= lock_i16;
      lp_ii_nib_s6 <= part_nibbles(lock_i16, lock_i16);
      lp_qq_nib_s6 <= part_nibbles(lock_q16, lock_q16);
    end
    if (lock_valid[6]) begin
      lp_ii_lo_s7 <= nibble_sum(lp_ii_nib_s6[39:0]);
      lp_ii_hi_s7 <= nibble_sum(lp_ii_nib_s6[79:40]);
      lp_qq_lo_s7 <= nibble_sum(lp_qq_nib_s6[39:0]);
      lp_qq_hi_s7 <= nibble_sum(lp_qq_nib_s6[79:40]);
    end
    if (lock_valid[7]) begin
      lp_ii_s8 <= part_sum(lp_ii_lo_s7, lp_ii_hi_s7);
      lp_qq_s8 <= part_sum(lp_qq_lo_s7, lp_qq_hi_s7);
    end
    if (lock_valid[8]) begin
      lp_nbd_s9 <= select_add(lp_ii_s8, ~lp_qq_s8, 1'b1);
      lp_nbp_s9 <= select_add(lp_ii_s8, lp_qq_s8, 1'b0);
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 9 to 11: lock and C/N0 filters. No 32-bit add ripples through a
  // whole cycle, because those paths came within 100 ps of the clock: the
  // differences are formed in halves, the upper half for both carries, and
  // joined ahead of the shift, and the sums are carry-selected.
  reg [48:0] lp_dld_s10;
  reg [48:0] lp_dlp_s10;
  reg [48:0] lp_dca_s10;
  reg [48:0] lp_dcw_s10;
  reg [31:0] lp_sld_s11;
  reg [31:0] lp_slp_s11;
  reg [31:0] lp_sca_s11;
  reg [31:0] lp_scw_s11;
  reg [31:0] lp_ldn_tag_s12 [0:15];
  reg [31:0] lp_ldn_s12;
  reg [31:0] lp_ldn_s99;
  reg [31:0] lp_lpn_tag_s12 [0:15];
  reg [31:0] lp_lpn_s12;
  reg [31:0] lp_lpn_s99;
  reg [31:0] lp_can_tag_s12 [0:15];
  reg [31:0] lp_can_s12;
  reg [31:0] lp_can_s99;
  reg [31:0] lp_cwn_tag_s12 [0:15];
  reg [31:0] lp_cwn_s12;
  reg [15:0] lp_pll_thr_s12;
  reg [31:0] lp_cwn_s99;

  // Difference in halves: {upper with carry, upper without, carry and lower}
  function [48:0] split_sub;
    input [31:0] left;
    input [31:0] right;
    reg [16:0] low;
    reg [15:0] high;
    reg [15:0] high_carry;
    begin
      low = {1'b0, left[15:0]} + {1'b0, ~right[15:0]} + 17'd1;
      high = left[31:16] + ~right[31:16];
      high_carry = left[31:16] + ~right[31:16] + 16'd1;
      split_sub = {high_carry, high, low};
    end
  endfunction

  function [31:0] split_join;
    input [48:0] halves;
    begin
      split_join = {halves[16] ? halves[48:33] : halves[32:17], halves[15:0]};
    end
  endfunction

  wire [15:0] abs_i16 = lp_i16_s6[15] ? (~lp_i16_s6 + 16'd1) : lp_i16_s6;
  wire [ 3:0] lock_k = lp_pll_word_s4[16+:4];
  wire [ 3:0] cn0_k = lp_cn0_word_s4[16+:4];
  wire [31:0] sld = $signed(split_join(lp_dld_s10)) >>> lock_k;
  wire [31:0] slp = $signed(split_join(lp_dlp_s10)) >>> lock_k;
  wire [31:0] sca = $signed(split_join(lp_dca_s10)) >>> cn0_k;
  wire [31:0] scw = $signed(split_join(lp_dcw_s10)) >>> cn0_k;
  always @(posedge clk) begin
    if (lock_valid[9]) begin
      lp_dld_s10 <= split_sub(lp_nbd_s9, lp_ld_s4);
      lp_dlp_s10 <= split_sub(lp_nbp_s9, lp_lpw_s4);
      lp_dca_s10 <= split_sub({8'd0, abs_i16, 8'd0}, lp_ca_s4);
      lp_dcw_s10 <= split_sub(lp_nbp_s9, lp_cw_s4);
    end
    if (lock_valid[10]) begin
      lp_sld_s11 <= sld;
      lp_slp_s11 <= slp;
      lp_sca_s11 <= sca;
      lp_scw_s11 <= scw;
    end
    if (lock_valid[11]) begin
      lp_ldn_s12 <= select_add(lp_ld_s4, lp_sld_s11, 1'b0);
      lp_lpn_s12 <= select_add(lp_lpw_s4, lp_slp_s11, 1'b0);
      lp_can_s12 <= select_add(lp_ca_s4, lp_sca_s11, 1'b0);
      lp_cwn_s12 <= select_add(lp_cw_s4, lp_scw_s11, 1'b0);
      lp_pll_thr_s12 <= lp_pll_word_s4[15:0];
    end
  end

  // ---------------------------------------------------------------------
  // Cycles 12 to 25: PLL lock indicator and C/N0

  reg [79:0] lp_thr_nib_s13;
  reg [79:0] lp_ps_nib_s13;
  reg [23:0] lp_thr_lo_s14;
  reg [23:0] lp_thr_hi_s14;
  reg [31:0] lp_thr_s15;
  reg [23:0] lp_ps_lo_s14;
  reg [23:0] lp_ps_hi_s14;
  reg [31:0] lp_ps_s15;
  reg lp_pll_ind_tag_s16[0:7];
  reg lp_pll_ind_s16;
  reg lp_pll_ind_s43;
  reg [17:0] lp_pn_lo_s16;
  reg [32:0] lp_pn_raw_s17;
  reg [31:0] lp_pn_s18;
  reg [31:0] lp_psm_s18;
  reg [4:0] lp_e_ps_s19;
  reg [4:0] lp_e_pn_s19;
  reg [4:0] lp_m_ps_s20;
  reg [4:0] lp_m_pn_s20;
  reg [14:0] lp_e771_ps_s20;
  reg [14:0] lp_e771_pn_s20;
  reg [15:0] lp_db_ps_s21;
  reg [15:0] lp_db_pn_s21;
  reg [19:0] lp_cdiff_s22;
  reg [19:0] lp_coff_s23;
  reg [19:0] lp_clen_s24;
  reg [19:0] lp_cround_s25;
  reg [7:0] lp_cn0_s26;
  reg [7:0] lp_cn0_tag_s26[0:7];
  reg [7:0] lp_cn0_s43;

  wire [15:0] pll_thr = lp_pll_thr_s12;
  wire [15:0] lp_scaled = lp_lpn_s12[30:15];
  wire [15:0] ca_amp = lp_can_s12[23:8];
  wire signed [33:0] ld_scaled = {{2{lp_ldn_s12[31]}}, lp_ldn_s12[31:15], 15'd0} <<< 1;
  wire [31:0] pn_in = lp_pn_s18;
  wire [31:0] ps_in = lp_psm_s18;
  wire [15:0] cn0_offset = lp_cn0_word_s22[0+:16];
  wire signed [19:0] cround_shift = $signed(lp_cround_s25) >>> 6;

  always @(posedge clk) begin
    if (lock_valid[12]) begin
      lp_thr_nib_s13 <= {
        nibble_product(pll_thr, lp_scaled[15:12]),
        nibble_product(pll_thr, lp_scaled[11:8]),
        nibble_product(pll_thr, lp_scaled[7:4]),
        nibble_product(pll_thr, lp_scaled[3:0])
      };
      lp_ps_nib_s13 <= {
        nibble_product(ca_amp, ca_amp[15:12]),
        nibble_product(ca_amp, ca_amp[11:8]),
        nibble_product(ca_amp, ca_amp[7:4]),
        nibble_product(ca_amp, ca_amp[3:0])
      };
    end
    if (lock_valid[13]) begin
      lp_thr_lo_s14 <= {4'd0, lp_thr_nib_s13[19:0]} + {lp_thr_nib_s13[39:20], 4'd0};
      lp_thr_hi_s14 <= {4'd0, lp_thr_nib_s13[59:40]} + {lp_thr_nib_s13[79:60], 4'd0};
      lp_ps_lo_s14  <= {4'd0, lp_ps_nib_s13[19:0]} + {lp_ps_nib_s13[39:20], 4'd0};
      lp_ps_hi_s14  <= {4'd0, lp_ps_nib_s13[59:40]} + {lp_ps_nib_s13[79:60], 4'd0};
    end
    if (lock_valid[14]) begin
      lp_thr_s15 <= {8'd0, lp_thr_lo_s14} + {lp_thr_hi_s14, 8'd0};
      lp_ps_s15  <= {8'd0, lp_ps_lo_s14} + {lp_ps_hi_s14, 8'd0};
    end
    if (lock_valid[15]) begin
      lp_pll_ind_s16 <= ld_scaled > $signed({2'b00, lp_thr_s15});
      lp_pn_lo_s16   <= {1'b0, lp_cwn_s12[16:0]} + {1'b0, ~lp_ps_s15[16:0]} + 18'd1;
    end
    if (lock_valid[16]) begin
      lp_pn_raw_s17 <= {
        {lp_cwn_s12[31], lp_cwn_s12[31:17]} + {1'b1, ~lp_ps_s15[31:17]} + {15'd0, lp_pn_lo_s16[17]},
        lp_pn_lo_s16[16:0]
      };
    end
    if (lock_valid[17]) begin
      lp_pn_s18  <= ($signed(lp_pn_raw_s17) < 33'sd1) ? 32'd1 : lp_pn_raw_s17[31:0];
      lp_psm_s18 <= (lp_ps_s15 == 32'd0) ? 32'd1 : lp_ps_s15;
    end
    if (lock_valid[18]) begin
      lp_e_ps_s19 <= top_bit(ps_in);
      lp_e_pn_s19 <= top_bit(pn_in);
    end
    if (lock_valid[19]) begin
      lp_m_ps_s20    <= mantissa(lp_psm_s18, lp_e_ps_s19);
      lp_m_pn_s20    <= mantissa(lp_pn_s18, lp_e_pn_s19);
      lp_e771_ps_s20 <= lp_e_ps_s19 * 10'd771;
      lp_e771_pn_s20 <= lp_e_pn_s19 * 10'd771;
    end
    if (lock_valid[20]) begin
      lp_db_ps_s21 <= {1'b0, lp_e771_ps_s20} + {6'd0, db_table(lp_m_ps_s20)};
      lp_db_pn_s21 <= {1'b0, lp_e771_pn_s20} + {6'd0, db_table(lp_m_pn_s20)};
    end
    if (lock_valid[21]) begin
      lp_cdiff_s22 <= {4'd0, lp_db_ps_s21} - {4'd0, lp_db_pn_s21};
    end
    if (lock_valid[22]) begin
      lp_coff_s23 <= lp_cdiff_s22 + {{4{cn0_offset[15]}}, cn0_offset};
    end
    if (lock_valid[23]) begin
      lp_clen_s24 <= lp_coff_s23 - {8'd0, len_db(lp_len_s23)};
    end
    if (lock_valid[24]) begin
      lp_cround_s25 <= lp_clen_s24 + 20'd32;
    end
    if (lock_valid[25]) begin
      lp_cn0_s26 <= (cround_shift < 0) ? 8'd0 : (cround_shift > 20'sd255) ? 8'd255 : cround_shift[7:0];
    end
  end

  assign lock_pll_ind = lp_pll_ind_s43;
  assign lock_cn0     = lp_cn0_s43;
  assign lock_ld_next = lp_ldn_s99;
  assign lock_lp_next = lp_lpn_s99;
  assign lock_ca_next = lp_can_s99;
  assign lock_cw_next = lp_cwn_s99;

  // Values read more than eight cycles on: tag arrays, and fetches a cycle ahead of use
  always @(posedge clk) begin
    if (lock_valid[4]) begin
      lp_cn0_word_tag_s4[lock_tag8[4]] <= lp_cn0_word_s4;
    end
    if (lock_valid[21]) begin
      lp_cn0_word_s22 <= lp_cn0_word_tag_s4[lock_tag8[21]];
    end
    if (lock_valid[4]) begin
      lp_len_tag_s4[lock_tag8[4]] <= lp_len_s4;
    end
    if (lock_valid[22]) begin
      lp_len_s23 <= lp_len_tag_s4[lock_tag8[22]];
    end
    if (lock_valid[12]) begin
      lp_ldn_tag_s12[lock_tag16[12]] <= lp_ldn_s12;
    end
    if (lock_valid[98]) begin
      lp_ldn_s99 <= lp_ldn_tag_s12[lock_tag16[98]];
    end
    if (lock_valid[12]) begin
      lp_lpn_tag_s12[lock_tag16[12]] <= lp_lpn_s12;
    end
    if (lock_valid[98]) begin
      lp_lpn_s99 <= lp_lpn_tag_s12[lock_tag16[98]];
    end
    if (lock_valid[12]) begin
      lp_can_tag_s12[lock_tag16[12]] <= lp_can_s12;
    end
    if (lock_valid[98]) begin
      lp_can_s99 <= lp_can_tag_s12[lock_tag16[98]];
    end
    if (lock_valid[12]) begin
      lp_cwn_tag_s12[lock_tag16[12]] <= lp_cwn_s12;
    end
    if (lock_valid[98]) begin
      lp_cwn_s99 <= lp_cwn_tag_s12[lock_tag16[98]];
    end
    if (lock_valid[26]) begin
      lp_cn0_tag_s26[lock_tag8[26]] <= lp_cn0_s26;
    end
    if (lock_valid[42]) begin
      lp_cn0_s43 <= lp_cn0_tag_s26[lock_tag8[42]];
    end
    if (lock_valid[16]) begin
      lp_pll_ind_tag_s16[lock_tag8[16]] <= lp_pll_ind_s16;
    end
    if (lock_valid[42]) begin
      lp_pll_ind_s43 <= lp_pll_ind_tag_s16[lock_tag8[42]];
    end
  end

endmodule
