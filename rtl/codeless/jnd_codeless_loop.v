// Loop update of the codeless monitor, run once per integration from the dump
// buffer. We normalize the 21 sums by one common shift, take every delay's
// magnitude and the prompt's angle with the sequential CORDIC, form the SLL
// discriminator with a second CORDIC run on the early and late magnitudes,
// then run the filters and the quality tests on one shared multiplier.
module jnd_codeless_loop (
    input wire clk,
    input wire rst_n,

    input  wire        loop_dump_done,
    input  wire [47:0] loop_dump_or,
    output wire [ 4:0] loop_rd_delay,
    input  wire [47:0] loop_rd_sr,
    input  wire [47:0] loop_rd_si,
    input  wire        loop_rd_sat,

    input wire [31:0] loop_hdr_n_end,
    input wire        loop_hdr_first,
    input wire        loop_hdr_pll_close,
    input wire        loop_hdr_sll_close,
    input wire        loop_hdr_marked,
    input wire [ 7:0] loop_hdr_tag,

    input wire [20:0] mon_reg_pll_k1,
    input wire [20:0] mon_reg_pll_k2,
    input wire [20:0] mon_reg_sll_k1,
    input wire [ 3:0] mon_reg_sll_tap,
    input wire [15:0] mon_reg_pres_thr,
    input wire [15:0] mon_reg_asym_thr,
    input wire [31:0] mon_reg_power_min,
    input wire [ 4:0] mon_reg_alarm_mask,

    output wire        loop_busy,
    output reg         loop_done,
    output reg  [ 4:0] loop_shift,
    output reg  [ 4:0] loop_flags,
    output reg  [ 4:0] loop_alarm_mask,
    output reg  [15:0] loop_ep16,
    output reg  [15:0] loop_es16,
    output reg  [29:0] loop_m_prompt,
    output reg  [30:0] loop_m_off,
    output reg  [34:0] loop_asym,
    output reg  [47:0] loop_pll_rate,
    output reg  [47:0] loop_pll_phase,
    output reg  [31:0] loop_tau,

    output reg         mon_upd_valid,
    output reg  [ 7:0] mon_upd_tag,
    output reg  [31:0] mon_upd_apply,
    output wire [31:0] mon_upd_tau,
    output wire [47:0] mon_upd_rate,
    output reg  [47:0] mon_upd_step
);

  `include "jnd_defs.vh"
  `include "jnd_regs.vh"

  localparam [3:0] LP_IDLE = 4'd0;
  localparam [3:0] LP_READ = 4'd1;
  localparam [3:0] LP_SCALE = 4'd2;
  localparam [3:0] LP_MAG = 4'd3;
  localparam [3:0] LP_COLLECT = 4'd4;
  localparam [3:0] LP_SLL = 4'd5;
  localparam [3:0] LP_SLL_WAIT = 4'd6;
  localparam [3:0] LP_FINISH = 4'd7;
  localparam [3:0] LP_DONE = 4'd8;

  localparam integer SUM_W = MON_SUM_W;
  localparam [4:0] PROMPT_DELAY = MON_PROMPT[4:0];
  localparam integer LAST_DELAY_INT = MON_DELAYS - 1;
  localparam [4:0] LAST_DELAY = LAST_DELAY_INT[4:0];
  localparam [3:0] TAP_MAX = MON_SLL_TAP_MAX[3:0];
  localparam [5:0] NORM_BITS = MON_NORM_BITS[5:0];

  reg [3:0] lp_state;
  reg [4:0] lp_delay;
  reg [3:0] lp_finish_step;

  // Settings and header of the update in progress
  reg [20:0] lp_pll_k1;
  reg [20:0] lp_pll_k2;
  reg [20:0] lp_sll_k1;
  reg [3:0] lp_sll_tap;
  reg [15:0] lp_pres_thr;
  reg [15:0] lp_asym_thr;
  reg [31:0] lp_power_min;
  reg lp_first;
  reg lp_pll_close;
  reg lp_sll_close;
  reg lp_marked;

  wire [3:0] lp_tap_use = (lp_sll_tap == 4'd0) ? 4'd1 : (lp_sll_tap > TAP_MAX) ? TAP_MAX : lp_sll_tap;
  wire [4:0] lp_early = PROMPT_DELAY - {1'b0, lp_tap_use};
  wire [4:0] lp_late = PROMPT_DELAY + {1'b0, lp_tap_use};

  // Normalization shift from the bit length of the OR of the sums
  reg [5:0] lp_length;
  integer bit_index;

  always @(*) begin
    lp_length = 6'd0;
    for (bit_index = 0; bit_index < SUM_W; bit_index = bit_index + 1) begin
      if (loop_dump_or[bit_index]) begin
        lp_length = bit_index[5:0] + 6'd1;
      end
    end
  end

  // The shift never exceeds 48 - 28, so its sixth bit stays 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [      5:0] lp_shift_wide = (lp_length > NORM_BITS) ? (lp_length - NORM_BITS) : 6'd0;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [      4:0] lp_shift_new = lp_shift_wide[4:0];

  // Scaled vector of one delay
  reg         [SUM_W-1:0] lp_sr;
  reg         [SUM_W-1:0] lp_si;
  wire signed [SUM_W-1:0] lp_sr_s = lp_sr;
  wire signed [SUM_W-1:0] lp_si_s = lp_si;
  // After the shift every value fits in 29 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] lp_x_full = lp_sr_s >>> loop_shift;
  wire signed [SUM_W-1:0] lp_y_full = lp_si_s >>> loop_shift;
  /* verilator lint_on UNUSEDSIGNAL */
  reg         [     31:0] lp_x;
  reg         [     31:0] lp_y;

  // CORDIC
  reg                     lp_cordic_start;
  reg         [     31:0] lp_cordic_x;
  reg         [     31:0] lp_cordic_y;
  wire                    lp_cordic_done;
  // Magnitudes stay below 2^30
  /* verilator lint_off UNUSEDSIGNAL */
  wire        [     31:0] lp_cordic_mag;
  /* verilator lint_on UNUSEDSIGNAL */
  wire        [     31:0] lp_cordic_ang;

  jnd_codeless_cordic u_cordic (
      .clk         (clk),
      .rst_n       (rst_n),
      .cordic_start(lp_cordic_start),
      .cordic_x    (lp_cordic_x),
      .cordic_y    (lp_cordic_y),
      .cordic_done (lp_cordic_done),
      .cordic_mag  (lp_cordic_mag),
      .cordic_ang  (lp_cordic_ang)
  );

  // Magnitudes kept for the discriminators and flags
  reg [29:0] lp_m_early;
  reg [29:0] lp_m_late;
  reg [29:0] lp_m_first;
  reg [31:0] lp_ang_prompt;
  reg lp_prompt_zero;
  reg lp_sat;

  wire [29:0] lp_mag = lp_cordic_mag[29:0];

  // Discriminators: eP16 = angP >>> 17, and the SLL vector of the early and
  // late magnitudes
  wire signed [31:0] lp_ang_p = lp_ang_prompt;
  // eP16 keeps 16 bits, and the SLL vector drops the two bits below >>> 2
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [31:0] lp_ep_wide = lp_ang_p >>> 17;
  wire [30:0] lp_m_sum = {1'b0, lp_m_early} + {1'b0, lp_m_late};
  wire [30:0] lp_m_diff = {1'b0, lp_m_early} - {1'b0, lp_m_late};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [31:0] lp_ang_sll = lp_cordic_ang;
  wire signed [31:0] lp_es_wide = lp_ang_sll >>> 14;
  wire [15:0] lp_es_clamped = (lp_es_wide > 32'sd32767) ? 16'h7FFF :
      (lp_es_wide < -32'sd32767) ? 16'h8001 : lp_es_wide[15:0];
  reg lp_sll_zero;

  // Shared multiplier, signed 17 by 17, in two cycles: the products with the
  // three low nibbles and the signed top five bits of b, then their sum. An
  // operand pair set in finish step s gives its product in step s + 3.
  reg signed [16:0] lp_mul_a;
  reg signed [16:0] lp_mul_b;
  reg signed [21:0] lp_mul_part[0:3];
  reg signed [33:0] lp_product;

  always @(posedge clk) begin
    lp_mul_part[0] <= lp_mul_a * $signed({1'b0, lp_mul_b[3:0]});
    lp_mul_part[1] <= lp_mul_a * $signed({1'b0, lp_mul_b[7:4]});
    lp_mul_part[2] <= lp_mul_a * $signed({1'b0, lp_mul_b[11:8]});
    lp_mul_part[3] <= lp_mul_a * $signed(lp_mul_b[16:12]);
    lp_product <= {{12{lp_mul_part[0][21]}}, lp_mul_part[0]} +
        {{8{lp_mul_part[1][21]}}, lp_mul_part[1], 4'd0} +
        {{4{lp_mul_part[2][21]}}, lp_mul_part[2], 8'd0} + {lp_mul_part[3], 12'd0};
  end

  // Filter terms: g(e, K, S) = (e * K) << S, taken modulo 2^48
  function [47:0] gain_term;
    input [33:0] product;
    input [4:0] shift;
    begin
      gain_term = {{14{product[33]}}, product} << shift;
    end
  endfunction

  wire [15:0] lp_k_pll1 = lp_pll_k1[MON_GAIN_K_LSB+:MON_GAIN_W];
  wire [15:0] lp_k_pll2 = lp_pll_k2[MON_GAIN_K_LSB+:MON_GAIN_W];
  wire [15:0] lp_k_sll1 = lp_sll_k1[MON_GAIN_K_LSB+:MON_GAIN_W];
  wire [ 4:0] lp_s_pll1 = lp_pll_k1[MON_GAIN_S_LSB+:MON_GAIN_SHIFT_W];
  wire [ 4:0] lp_s_pll2 = lp_pll_k2[MON_GAIN_S_LSB+:MON_GAIN_SHIFT_W];
  wire [ 4:0] lp_s_sll1 = lp_sll_k1[MON_GAIN_S_LSB+:MON_GAIN_SHIFT_W];

  // The SLL delay is taken modulo 2^32
  /* verilator lint_off UNUSEDSIGNAL */
  wire [47:0] lp_tau_full = gain_term(lp_product, lp_s_sll1);
  /* verilator lint_on UNUSEDSIGNAL */

  // Loop filter state; the first integration of a run starts from 0
  reg  [47:0] lp_state_rate;
  reg  [47:0] lp_state_phase;
  reg  [31:0] lp_state_tau;
  wire [47:0] lp_base_rate = lp_first ? 48'd0 : lp_state_rate;
  wire [47:0] lp_base_phase = lp_first ? 48'd0 : lp_state_phase;
  wire [31:0] lp_base_tau = lp_first ? 32'd0 : lp_state_tau;

  reg  [47:0] lp_rate_term;
  reg  [47:0] lp_step_term;
  reg  [31:0] lp_tau_term;
  reg  [24:0] lp_rate_lo;
  reg  [24:0] lp_phase_lo;
  reg  [31:0] lp_pres_lo;
  reg  [47:0] lp_pres_product;
  reg  [31:0] lp_asym_lo;
  reg  [47:0] lp_asym_product;
  reg  [34:0] lp_asym_early;
  reg  [34:0] lp_asym_late;
  reg  [34:0] lp_asym_abs;
  reg  [18:0] lp_asym_diff_lo;
  reg  [18:0] lp_asym_abs_lo;
  wire [47:0] lp_power_level = {lp_power_min, 16'd0} >> loop_shift;

  // Sums of the early and late magnitudes for ASYM, added in two halves in the
  // two cycles after each magnitude
  reg         lp_acc_go;
  reg         lp_acc_hi;
  reg         lp_acc_early;
  reg         lp_acc_late;
  reg  [29:0] lp_acc_mag;
  reg         lp_acc_carry_early;
  reg         lp_acc_carry_late;

  wire [18:0] lp_acc_early_lo = {1'b0, lp_asym_early[17:0]} + {1'b0, lp_acc_mag[17:0]};
  wire [18:0] lp_acc_late_lo = {1'b0, lp_asym_late[17:0]} + {1'b0, lp_acc_mag[17:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_acc_go <= 1'b0;
      lp_acc_hi <= 1'b0;
    end else begin
      lp_acc_go <= (lp_state == LP_COLLECT);
      lp_acc_hi <= lp_acc_go;
    end
  end

  always @(posedge clk) begin
    if (lp_state == LP_IDLE) begin
      if (loop_dump_done) begin
        lp_asym_early <= 35'd0;
        lp_asym_late  <= 35'd0;
      end
    end else if (lp_state == LP_COLLECT) begin
      lp_acc_mag   <= lp_mag;
      lp_acc_early <= (lp_delay < PROMPT_DELAY);
      lp_acc_late  <= (lp_delay > PROMPT_DELAY);
    end else if (lp_acc_go) begin
      if (lp_acc_early) begin
        lp_asym_early[17:0] <= lp_acc_early_lo[17:0];
      end
      if (lp_acc_late) begin
        lp_asym_late[17:0] <= lp_acc_late_lo[17:0];
      end
      lp_acc_carry_early <= lp_acc_early_lo[18];
      lp_acc_carry_late  <= lp_acc_late_lo[18];
    end else if (lp_acc_hi) begin
      if (lp_acc_early) begin
        lp_asym_early[34:18] <= lp_asym_early[34:18] + {5'd0, lp_acc_mag[29:18]} +
            {16'd0, lp_acc_carry_early};
      end
      if (lp_acc_late) begin
        lp_asym_late[34:18] <= lp_asym_late[34:18] + {5'd0, lp_acc_mag[29:18]} + {16'd0, lp_acc_carry_late};
      end
    end
  end

  // Sequencer
  assign loop_rd_delay = lp_delay;
  assign loop_busy = (lp_state != LP_IDLE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lp_state        <= LP_IDLE;
      lp_delay        <= 5'd0;
      lp_finish_step  <= 4'd0;
      lp_cordic_start <= 1'b0;
      loop_done       <= 1'b0;
      mon_upd_valid   <= 1'b0;
      lp_state_rate   <= 48'd0;
      lp_state_phase  <= 48'd0;
      lp_state_tau    <= 32'd0;
    end else begin
      lp_cordic_start <= 1'b0;
      loop_done       <= 1'b0;
      mon_upd_valid   <= 1'b0;
      case (lp_state)
        LP_IDLE: begin
          if (loop_dump_done) begin
            lp_state <= LP_READ;
            lp_delay <= 5'd0;
          end
        end
        LP_READ: lp_state <= LP_SCALE;
        LP_SCALE: begin
          lp_cordic_start <= 1'b1;
          lp_state        <= LP_MAG;
        end
        LP_MAG: begin
          if (lp_cordic_done) begin
            lp_state <= LP_COLLECT;
          end
        end
        LP_COLLECT: begin
          if (lp_delay == LAST_DELAY) begin
            lp_state <= LP_SLL;
          end else begin
            lp_delay <= lp_delay + 1'b1;
            lp_state <= LP_READ;
          end
        end
        LP_SLL: begin
          lp_cordic_start <= 1'b1;
          lp_state        <= LP_SLL_WAIT;
        end
        LP_SLL_WAIT: begin
          if (lp_cordic_done) begin
            lp_state       <= LP_FINISH;
            lp_finish_step <= 4'd0;
          end
        end
        LP_FINISH: begin
          lp_finish_step <= lp_finish_step + 1'b1;
          if (lp_finish_step == 4'd10) begin
            lp_state <= LP_DONE;
          end
        end
        default: begin
          lp_state       <= LP_IDLE;
          loop_done      <= 1'b1;
          mon_upd_valid  <= 1'b1;
          lp_state_rate  <= loop_pll_rate;
          lp_state_phase <= loop_pll_phase;
          lp_state_tau   <= loop_tau;
        end
      endcase
    end
  end

  // Datapath
  always @(posedge clk) begin
    case (lp_state)
      LP_IDLE: begin
        if (loop_dump_done) begin
          lp_pll_k1       <= mon_reg_pll_k1;
          lp_pll_k2       <= mon_reg_pll_k2;
          lp_sll_k1       <= mon_reg_sll_k1;
          lp_sll_tap      <= mon_reg_sll_tap;
          lp_pres_thr     <= mon_reg_pres_thr;
          lp_asym_thr     <= mon_reg_asym_thr;
          lp_power_min    <= mon_reg_power_min;
          loop_alarm_mask <= mon_reg_alarm_mask;
          lp_first        <= loop_hdr_first;
          lp_pll_close    <= loop_hdr_pll_close;
          lp_sll_close    <= loop_hdr_sll_close;
          lp_marked       <= loop_hdr_marked;
          mon_upd_tag     <= loop_hdr_tag;
          mon_upd_apply   <= loop_hdr_n_end + MON_UPDATE_DELAY;
          loop_shift      <= lp_shift_new;
          lp_sat          <= 1'b0;
        end
      end
      LP_READ: begin
        lp_sr  <= loop_rd_sr;
        lp_si  <= loop_rd_si;
        lp_sat <= lp_sat || loop_rd_sat;
      end
      LP_SCALE: begin
        lp_cordic_x <= lp_x_full[31:0];
        lp_cordic_y <= lp_y_full[31:0];
        lp_x        <= lp_x_full[31:0];
        lp_y        <= lp_y_full[31:0];
      end
      LP_COLLECT: begin

        if (lp_delay == 5'd0) begin
          lp_m_first <= lp_mag;
        end
        if (lp_delay == PROMPT_DELAY) begin
          loop_m_prompt  <= lp_mag;
          lp_ang_prompt  <= lp_cordic_ang;
          lp_prompt_zero <= (lp_x == 32'd0) && (lp_y == 32'd0);
        end
        if (lp_delay == LAST_DELAY) begin
          loop_m_off <= {1'b0, lp_m_first} + {1'b0, lp_mag};
        end
        if (lp_delay == lp_early) begin
          lp_m_early <= lp_mag;
        end
        if (lp_delay == lp_late) begin
          lp_m_late <= lp_mag;
        end
      end
      LP_SLL: begin
        lp_cordic_x <= {3'b000, lp_m_sum[30:2]};
        lp_cordic_y <= {{3{lp_m_diff[30]}}, lp_m_diff[30:2]};
        lp_sll_zero <= (lp_m_sum[30:2] == 29'd0);
        loop_ep16   <= lp_prompt_zero ? 16'd0 : lp_ep_wide[15:0];
      end
      LP_SLL_WAIT: begin
        if (lp_cordic_done) begin
          loop_es16 <= lp_sll_zero ? 16'd0 : lp_es_clamped;
        end
      end
      LP_FINISH: begin
        case (lp_finish_step)
          4'd0: begin
            lp_asym_diff_lo <= {1'b0, lp_asym_late[17:0]} - {1'b0, lp_asym_early[17:0]};
            lp_mul_a        <= {loop_ep16[15], loop_ep16};
            lp_mul_b        <= {lp_k_pll2[15], lp_k_pll2};
          end
          4'd1: begin
            loop_asym <= {
              lp_asym_late[34:18] - lp_asym_early[34:18] - {16'd0, lp_asym_diff_lo[18]},
              lp_asym_diff_lo[17:0]
            };
            lp_mul_a <= {loop_ep16[15], loop_ep16};
            lp_mul_b <= {lp_k_pll1[15], lp_k_pll1};
          end
          4'd2: begin
            lp_asym_abs_lo <= loop_asym[34] ? ({1'b0, ~loop_asym[17:0]} + 19'd1) : {1'b0, loop_asym[17:0]};
            lp_mul_a <= {loop_es16[15], loop_es16};
            lp_mul_b <= {lp_k_sll1[15], lp_k_sll1};
          end
          4'd3: begin
            lp_asym_abs <= {
              loop_asym[34] ? (~loop_asym[34:18] + {16'd0, lp_asym_abs_lo[18]}) : loop_asym[34:18],
              lp_asym_abs_lo[17:0]
            };
            lp_rate_term <= gain_term(lp_product, lp_s_pll2);
            lp_mul_a <= {1'b0, lp_pres_thr};
            lp_mul_b <= {1'b0, loop_m_off[15:0]};
          end
          4'd4: begin
            lp_step_term <= gain_term(lp_product, lp_s_pll1);
            lp_rate_lo   <= {1'b0, lp_base_rate[23:0]} + {1'b0, lp_rate_term[23:0]};
            lp_mul_a     <= {1'b0, lp_pres_thr};
            lp_mul_b     <= {2'b00, loop_m_off[30:16]};
          end
          4'd5: begin
            lp_tau_term <= lp_tau_full[31:0];
            loop_pll_rate <= {
              lp_base_rate[47:24] + lp_rate_term[47:24] + {23'd0, lp_rate_lo[24]}, lp_rate_lo[23:0]
            };
            lp_phase_lo <= {1'b0, lp_base_phase[23:0]} + {1'b0, lp_step_term[23:0]};
            lp_mul_a <= {1'b0, lp_asym_thr};
            lp_mul_b <= {1'b0, loop_m_prompt[15:0]};
          end
          4'd6: begin
            lp_pres_lo <= lp_product[31:0];
            loop_pll_phase <= {
              lp_base_phase[47:24] + lp_step_term[47:24] + {23'd0, lp_phase_lo[24]},
              lp_phase_lo[23:0]
            };
            mon_upd_step <= lp_step_term;
            loop_tau <= lp_base_tau + lp_tau_term;
            lp_mul_a <= {1'b0, lp_asym_thr};
            lp_mul_b <= {3'b000, loop_m_prompt[29:16]};
          end
          4'd7: begin
            lp_pres_product <= {lp_product[31:0] + {16'd0, lp_pres_lo[31:16]}, lp_pres_lo[15:0]};
          end
          4'd8: begin
            lp_asym_lo <= lp_product[31:0];
            if (!lp_pll_close) begin
              loop_pll_rate  <= 48'd0;
              loop_pll_phase <= 48'd0;
              mon_upd_step   <= 48'd0;
            end
            if (!lp_sll_close) begin
              loop_tau <= 32'd0;
            end
          end
          4'd9: begin
            lp_asym_product <= {lp_product[31:0] + {16'd0, lp_asym_lo[31:16]}, lp_asym_lo[15:0]};
          end
          default: begin
            loop_flags[MON_FLAG_ABSENT] <= ({13'd0, loop_m_prompt, 5'd0} < lp_pres_product);
            loop_flags[MON_FLAG_ASYMMETRY] <= (lp_asym_thr != 16'd0) &&
                ({9'd0, lp_asym_abs, 4'd0} > lp_asym_product);
            loop_flags[MON_FLAG_POWER_LOW] <= ({18'd0, loop_m_prompt} < lp_power_level);
            loop_flags[MON_FLAG_SATURATED] <= lp_sat;
            loop_flags[MON_FLAG_AID_LOCK_LOST] <= lp_marked;
          end
        endcase
      end
      default: ;
    endcase
  end

  assign mon_upd_tau  = loop_tau;
  assign mon_upd_rate = loop_pll_rate;

endmodule
