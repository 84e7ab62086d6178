// Secondary-code and bit sync, off the update path.
// A channel whose sign history is full raises a job. We read its loop state in
// a spare RAM cycle and its secondary code from the code RAM, fill a 128-chip
// replica two chips per cycle, then evaluate one rotation per cycle: the pilot
// correlation against the code and the data transition histogram against a
// one-hot bit mask. The best rotation becomes an offset, reduced modulo the
// code length, and waits in a per-channel result table for the next dump.
module jnd_sync_engine (
    input wire clk,
    input wire rst_n,

    // Jobs and results
    input  wire        sync_launch_valid,
    input  wire [ 5:0] sync_launch_ch,
    input  wire        sync_clear_valid,
    input  wire [ 5:0] sync_clear_ch,
    input  wire [ 5:0] sync_look_ch,
    output wire        sync_look_done,
    output wire        sync_look_found,
    output wire [ 6:0] sync_look_poff,
    output wire [ 6:0] sync_look_doff,
    output wire        sync_look_pol,
    output wire [ 7:0] sync_look_gen,
    output wire [63:0] sync_busy,

    // Loop-state read in a spare cycle; only the histories and job fields are used
    output wire         sync_rd_req,
    output wire [  5:0] sync_rd_ch,
    input  wire         sync_rd_grant,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [767:0] sync_rd_data,
    /* verilator lint_on UNUSEDSIGNAL */

    // Profile word with the thresholds
    output wire [ 2:0] sync_prof_sel,
    input  wire [15:0] sync_prof_word,

    // Secondary-code RAM
    output wire        sync_sc_req_valid,
    output wire [ 6:0] sync_sc_req_addr,
    input  wire        sync_sc_req_ready,
    input  wire        sync_sc_rsp_valid,
    input  wire [63:0] sync_sc_rsp_data
);

  `include "jnd_defs.vh"

  // Job states
  localparam [3:0] SE_IDLE = 4'd0;
  localparam [3:0] SE_READ = 4'd1;
  localparam [3:0] SE_CAPTURE = 4'd2;
  localparam [3:0] SE_CODE_LO = 4'd3;
  localparam [3:0] SE_WAIT_LO = 4'd4;
  localparam [3:0] SE_CODE_HI = 4'd5;
  localparam [3:0] SE_WAIT_HI = 4'd6;
  localparam [3:0] SE_FILL = 4'd7;
  localparam [3:0] SE_EVAL = 4'd8;
  localparam [3:0] SE_DRAIN = 4'd9;
  localparam [3:0] SE_MOD = 4'd10;
  localparam [3:0] SE_MOD_DATA = 4'd11;
  localparam [3:0] SE_WRITE = 4'd12;
  localparam [3:0] SE_PICK = 4'd13;

  localparam [7:0] DRAIN_LAST = 8'd2;
  localparam [3:0] MOD_LAST = 4'd8;

  reg [3:0] se_state_q;

  // Per-channel job flags and results
  reg [63:0] se_pending_q;
  reg [63:0] se_running_q;
  reg [63:0] se_discard_q;
  reg [63:0] se_done_q;
  reg [63:0] se_found_q;
  reg [63:0] se_pol_q;
  reg [6:0] se_poff_q[0:63];
  reg [6:0] se_doff_q[0:63];
  reg [7:0] se_gen_q[0:63];

  // Current job
  reg [5:0] se_ch_q;
  reg [5:0] se_rr_q;
  reg [127:0] se_hist_p_q;
  reg [127:0] se_hist_d_q;
  reg [7:0] se_gen_job_q;
  reg [6:0] se_q0p_q;
  reg [6:0] se_q0d_q;
  reg se_bit_sync_q;
  reg [7:0] se_lp_q;
  reg [7:0] se_ld_q;
  reg [5:0] se_entry_q;
  reg [6:0] se_offp_q;
  reg [6:0] se_offd_q;
  reg [2:0] se_prof_q;
  reg [63:0] se_code_lo_q;
  reg [127:0] se_code_q;

  // Replica and mask shift registers
  reg [127:0] se_rep_q;
  reg [126:0] se_mask_q;
  reg [6:0] se_kp_q;
  reg [6:0] se_kd_q;
  reg [8:0] se_t_q;
  reg [7:0] se_count_q;

  // Search pipeline
  reg [7:0] se_pc_p_q;
  reg [7:0] se_pc_d_q;
  reg [8:0] se_t_s1_q;
  reg se_in_p_s1_q;
  reg se_in_d_s1_q;
  reg se_v_s1_q;
  reg se_best_p_valid_q;
  reg [7:0] se_best_p_mag_q;
  reg se_best_p_neg_q;
  reg [8:0] se_best_p_t_q;
  reg se_best_d_valid_q;
  reg [7:0] se_best_d_q;
  reg [8:0] se_best_d_t_q;

  // Modulo reduction
  reg [8:0] se_mod_p_q;
  reg [8:0] se_mod_d_q;
  reg [3:0] se_mod_step_q;

  // Channel pick, rotating from the last job. The rotated flags are registered
  // every cycle, the pick is registered in the idle cycle and taken in the
  // next one, so the rotate, the search and the add each have a cycle. The
  // rotated copy can miss a launch of the last cycle but never shows a flag
  // that is no longer pending, since only the pick clears one.
  reg [63:0] se_rotated_q;
  wire [63:0] se_rotated = se_rotated_q;
  reg [7:0] se_group_any;
  reg [2:0] se_group;
  reg [2:0] se_member;
  reg [7:0] se_group_bits;
  integer group_index;
  integer member_index;
  always @(*) begin
    for (group_index = 0; group_index < 8; group_index = group_index + 1) begin
      se_group_any[group_index] = |se_rotated[group_index*8+:8];
    end
    se_group = 3'd0;
    for (group_index = 7; group_index >= 0; group_index = group_index - 1) begin
      if (se_group_any[group_index]) begin
        se_group = group_index[2:0];
      end
    end
    se_group_bits = se_rotated[se_group*8+:8];
    se_member = 3'd0;
    for (member_index = 7; member_index >= 0; member_index = member_index - 1) begin
      if (se_group_bits[member_index]) begin
        se_member = member_index[2:0];
      end
    end
  end

  reg [5:0] se_pick_offset_q;
  wire [5:0] se_pick_ch = se_rr_q + se_pick_offset_q;

  // Chip sources for the fill and the search
  wire [6:0] se_kp_next1 = ({1'b0, se_kp_q} + 8'd1 == se_lp_q) ? 7'd0 : se_kp_q + 7'd1;
  wire [6:0] se_kp_next2 = ({1'b0, se_kp_next1} + 8'd1 == se_lp_q) ? 7'd0 : se_kp_next1 + 7'd1;
  wire [6:0] se_kd_next1 = ({1'b0, se_kd_q} + 8'd1 == se_ld_q) ? 7'd0 : se_kd_q + 7'd1;
  wire [6:0] se_kd_next2 = ({1'b0, se_kd_next1} + 8'd1 == se_ld_q) ? 7'd0 : se_kd_next1 + 7'd1;
  wire se_chip_a = se_code_q[se_kp_q];
  wire se_chip_b = se_code_q[se_kp_next1];
  wire se_mark_a = (se_kd_q == 7'd0);
  wire se_mark_b = (se_kd_next1 == 7'd0);

  // Correlation and histogram of the current rotation
  wire [127:0] se_diff = se_hist_p_q ^ se_rep_q;
  wire [126:0] se_trans = se_hist_d_q[126:0] ^ se_hist_d_q[127:1];
  wire [126:0] se_hits = se_trans & se_mask_q;

  function [7:0] popcount128;
    input [127:0] bits;
    integer index;
    begin
      popcount128 = 8'd0;
      for (index = 0; index < 128; index = index + 1) begin
        popcount128 = popcount128 + {7'd0, bits[index]};
      end
    end
  endfunction

  // |Cp| = |128 - 2 D| and its sign
  wire se_p_neg = (se_pc_p_q > 8'd64);
  wire [7:0] se_p_mag = se_p_neg ? ({se_pc_p_q[6:0], 1'b0} - 8'd128) : (8'd128 - {se_pc_p_q[6:0], 1'b0});

  // Result fields
  wire se_skip_pilot = se_bit_sync_q && (se_lp_q == 8'd1);
  wire [7:0] se_sync_thr = sync_prof_word[7:0];
  wire [7:0] se_bit_thr = sync_prof_word[15:8];
  wire se_found_p = se_skip_pilot || (se_best_p_mag_q >= se_sync_thr);
  wire se_found_d = !se_bit_sync_q || (se_best_d_q >= se_bit_thr);

  // Restoring modulo, one step per cycle
  // The trial divisors are registers shifted right at every step, which keeps
  // a variable shifter out of the compare-subtract.
  reg [16:0] se_p_trial_div;
  reg [16:0] se_d_trial_div;
  wire [8:0] se_mod_p_next = ({8'd0, se_mod_p_q} >= se_p_trial_div) ? se_mod_p_q - se_p_trial_div[8:0] : se_mod_p_q;
  wire [8:0] se_mod_d_next = ({8'd0, se_mod_d_q} >= se_d_trial_div) ? se_mod_d_q - se_d_trial_div[8:0] : se_mod_d_q;

  wire [8:0] se_raw_p = {2'b00, se_offp_q} + se_best_p_t_q - 9'd1 - {2'b00, se_q0p_q};
  wire [8:0] se_raw_d = {2'b00, se_offd_q} + se_best_d_t_q - 9'd1 - {2'b00, se_q0d_q};
  wire [7:0] se_eval_len = (se_lp_q > se_ld_q) ? se_lp_q : se_ld_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      se_state_q       <= SE_IDLE;
      se_pending_q     <= 64'd0;
      se_running_q     <= 64'd0;
      se_discard_q     <= 64'd0;
      se_done_q        <= 64'd0;
      se_rr_q          <= 6'd0;
      se_v_s1_q        <= 1'b0;
      se_count_q       <= 8'd0;
      se_mod_step_q    <= 4'd0;
      se_pick_offset_q <= 6'd0;
      se_rotated_q     <= 64'd0;
    end else begin
      se_v_s1_q    <= 1'b0;
      se_rotated_q <= (se_pending_q >> se_rr_q) | (se_pending_q << (7'd64 - {1'b0, se_rr_q}));

      // Launch and clear from the datapath
      if (sync_clear_valid) begin
        se_done_q[sync_clear_ch] <= 1'b0;
        if (se_pending_q[sync_clear_ch] || se_running_q[sync_clear_ch]) begin
          se_discard_q[sync_clear_ch] <= 1'b1;
        end
      end
      if (sync_launch_valid) begin
        se_pending_q[sync_launch_ch] <= 1'b1;
        se_discard_q[sync_launch_ch] <= 1'b0;
      end

      case (se_state_q)
        SE_IDLE: begin
          se_pick_offset_q <= {se_group, se_member};
          if (|se_group_any) begin
            se_state_q <= SE_PICK;
          end
        end

        SE_PICK: begin
          se_ch_q <= se_pick_ch;
          se_rr_q <= se_pick_ch + 6'd1;
          se_pending_q[se_pick_ch] <= 1'b0;
          se_running_q[se_pick_ch] <= 1'b1;
          se_state_q <= SE_READ;
        end

        SE_READ: begin
          if (sync_rd_grant) begin
            se_state_q <= SE_CAPTURE;
          end
        end

        SE_CAPTURE: begin
          se_state_q <= SE_CODE_LO;
        end

        SE_CODE_LO: begin
          if (sync_sc_req_ready) begin
            se_state_q <= SE_WAIT_LO;
          end
        end

        SE_WAIT_LO: begin
          if (sync_sc_rsp_valid) begin
            se_state_q <= SE_CODE_HI;
          end
        end

        SE_CODE_HI: begin
          if (sync_sc_req_ready) begin
            se_state_q <= SE_WAIT_HI;
          end
        end

        SE_WAIT_HI: begin
          if (sync_sc_rsp_valid) begin
            se_state_q <= SE_FILL;
            se_count_q <= 8'd0;
          end
        end

        SE_FILL: begin
          se_count_q <= se_count_q + 8'd1;
          if (se_count_q == 8'd63) begin
            se_state_q <= SE_EVAL;
            se_count_q <= 8'd0;
          end
        end

        SE_EVAL: begin
          se_v_s1_q  <= 1'b1;
          se_count_q <= se_count_q + 8'd1;
          if (se_count_q + 8'd1 == se_eval_len) begin
            se_state_q <= SE_DRAIN;
            se_count_q <= 8'd0;
          end
        end

        SE_DRAIN: begin
          se_count_q <= se_count_q + 8'd1;
          if (se_count_q == DRAIN_LAST) begin
            se_state_q <= SE_MOD;
            se_mod_step_q <= 4'd0;
          end
        end

        SE_MOD: begin
          se_mod_step_q <= se_mod_step_q + 4'd1;
          if (se_mod_step_q == MOD_LAST) begin
            se_mod_step_q <= 4'd0;
            se_state_q <= se_bit_sync_q ? SE_WRITE : SE_MOD_DATA;
          end
        end

        SE_MOD_DATA: begin
          se_mod_step_q <= se_mod_step_q + 4'd1;
          if (se_mod_step_q == MOD_LAST) begin
            se_state_q <= SE_WRITE;
          end
        end

        SE_WRITE: begin
          se_running_q[se_ch_q] <= 1'b0;
          if (!se_discard_q[se_ch_q] && !(sync_clear_valid && sync_clear_ch == se_ch_q)) begin
            se_done_q[se_ch_q] <= 1'b1;
          end
          se_discard_q[se_ch_q] <= 1'b0;
          se_state_q <= SE_IDLE;
        end

        default: se_state_q <= SE_IDLE;
      endcase
    end
  end

  // Job datapath
  always @(posedge clk) begin
    case (se_state_q)
      SE_CAPTURE: begin
        se_hist_p_q <= sync_rd_data[16*32+:128];
        se_hist_d_q <= sync_rd_data[20*32+:128];
        se_gen_job_q <= sync_rd_data[14*32+8+:8];
        se_q0p_q <= sync_rd_data[14*32+16+:7];
        se_q0d_q <= sync_rd_data[14*32+23+:7];
        se_bit_sync_q <= sync_rd_data[14*32+30];
        se_lp_q <= (sync_rd_data[15*32+:7] == 7'd0) ? 8'd128 : {1'b0, sync_rd_data[15*32+:7]};
        se_ld_q <= (sync_rd_data[15*32+7+:7] == 7'd0) ? 8'd128 : {1'b0, sync_rd_data[15*32+7+:7]};
        se_entry_q <= sync_rd_data[15*32+14+:6];
        se_offp_q <= sync_rd_data[15*32+20+:7];
        se_prof_q <= sync_rd_data[15*32+27+:3];
        se_offd_q <= sync_rd_data[7*32+16+:7];
      end

      SE_WAIT_LO: begin
        if (sync_sc_rsp_valid) begin
          se_code_lo_q <= sync_sc_rsp_data;
        end
      end

      SE_WAIT_HI: begin
        se_kp_q <= 7'd0;
        se_kd_q <= 7'd0;
        se_t_q <= 9'd0;
        se_best_p_valid_q <= 1'b0;
        se_best_d_valid_q <= 1'b0;
        if (sync_sc_rsp_valid) begin
          se_code_q <= {sync_sc_rsp_data, se_code_lo_q};
        end
      end

      SE_FILL: begin
        se_rep_q  <= {se_rep_q[125:0], se_chip_a, se_chip_b};
        se_mask_q <= {se_mask_q[124:0], se_mark_a, se_mark_b};
        se_kp_q   <= se_kp_next2;
        se_kd_q   <= se_kd_next2;
        se_t_q    <= se_t_q + 9'd2;
      end

      SE_EVAL: begin
        se_rep_q  <= {se_rep_q[126:0], se_chip_a};
        se_mask_q <= {se_mask_q[125:0], se_mark_a};
        se_kp_q   <= se_kp_next1;
        se_kd_q   <= se_kd_next1;
        se_t_q    <= se_t_q + 9'd1;
      end

      SE_DRAIN: begin
        se_mod_p_q     <= se_skip_pilot ? {2'b00, se_offp_q} : se_raw_p;
        se_mod_d_q     <= se_raw_d;
        se_p_trial_div <= {1'b0, se_lp_q, 8'd0};
        se_d_trial_div <= {1'b0, se_ld_q, 8'd0};
      end

      SE_MOD: begin
        se_mod_p_q     <= se_mod_p_next;
        se_mod_d_q     <= se_mod_d_next;
        se_p_trial_div <= se_p_trial_div >> 1;
        se_d_trial_div <= se_d_trial_div >> 1;
        if (se_mod_step_q == MOD_LAST) begin
          se_d_trial_div <= {1'b0, se_ld_q, 8'd0};
        end
        if (se_mod_step_q == MOD_LAST && !se_bit_sync_q) begin
          se_mod_d_q <= se_mod_p_next;
        end
      end

      SE_MOD_DATA: begin
        se_mod_d_q     <= se_mod_d_next;
        se_d_trial_div <= se_d_trial_div >> 1;
      end

      default: begin
      end
    endcase

    // Search pipeline: counts, then best
    se_pc_p_q    <= popcount128(se_diff);
    se_pc_d_q    <= popcount128({1'b0, se_hits});
    se_t_s1_q    <= se_t_q;
    se_in_p_s1_q <= ({1'b0, se_t_q} < 10'd128 + {2'b00, se_lp_q});
    se_in_d_s1_q <= ({1'b0, se_t_q} < 10'd128 + {2'b00, se_ld_q});

    if (se_v_s1_q && se_in_p_s1_q && (!se_best_p_valid_q || se_p_mag > se_best_p_mag_q)) begin
      se_best_p_valid_q <= 1'b1;
      se_best_p_mag_q   <= se_p_mag;
      se_best_p_neg_q   <= se_p_neg;
      se_best_p_t_q     <= se_t_s1_q;
    end
    if (se_v_s1_q && se_in_d_s1_q && (!se_best_d_valid_q || se_pc_d_q > se_best_d_q)) begin
      se_best_d_valid_q <= 1'b1;
      se_best_d_q       <= se_pc_d_q;
      se_best_d_t_q     <= se_t_s1_q;
    end

    // Result table
    if (se_state_q == SE_WRITE) begin
      se_found_q[se_ch_q] <= se_found_p && se_found_d;
      se_pol_q[se_ch_q]   <= se_skip_pilot ? 1'b0 : se_best_p_neg_q;
      se_poff_q[se_ch_q]  <= se_mod_p_q[6:0];
      se_doff_q[se_ch_q]  <= se_mod_d_q[6:0];
      se_gen_q[se_ch_q]   <= se_gen_job_q;
    end
  end

  // Ports
  assign sync_rd_req       = (se_state_q == SE_READ);
  assign sync_rd_ch        = se_ch_q;
  assign sync_prof_sel     = se_prof_q;
  assign sync_sc_req_valid = (se_state_q == SE_CODE_LO) || (se_state_q == SE_CODE_HI);
  assign sync_sc_req_addr  = {se_entry_q, (se_state_q == SE_CODE_HI)};
  assign sync_busy         = se_pending_q | se_running_q;
  assign sync_look_done    = se_done_q[sync_look_ch];
  assign sync_look_found   = se_found_q[sync_look_ch];
  assign sync_look_poff    = se_poff_q[sync_look_ch];
  assign sync_look_doff    = se_doff_q[sync_look_ch];
  assign sync_look_pol     = se_pol_q[sync_look_ch];
  assign sync_look_gen     = se_gen_q[sync_look_ch];

endmodule
