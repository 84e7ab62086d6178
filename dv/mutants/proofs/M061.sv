// M061: the wipe-off and the accumulators of one engine against the mutant
// whose select of an absent input reads as not blanked. Both copies read the
// same free samples, selects, code windows and slots, and start from one
// state.
//
// Assumed, from the engine context proof (engine_context.sby, proved by PDR on
// a whole six-input engine): an active stage 0 never selects an absent input,
// and stage 5 is active exactly five cycles after an active stage 0. The
// four-input pair takes the same two facts from the engine checker, which
// asserts them in the engine bench (a_active_input_present, a_once and
// a_no_extra).
//
// Shown: the samples and wipe-off values never differ, the blank flag differs
// only at an inactive stage 5, and the sums, flags and blank counts of every
// slot never differ. The blank count at stage 6 differs only after an inactive
// stage 5, and the dump posts a record only two cycles after an active one
// (a_post_active in the engine checker), so no record differs either.
module M061 (
    input logic        clk,
    input logic        go_s0,
    input logic [ 2:0] eng_input_s0,
    input logic [39:0] eng_taps_s0,
    input logic [35:0] eng_proc_i,
    input logic [35:0] eng_proc_q,
    input logic [ 5:0] eng_proc_blank,
    input logic [ 5:0] eng_chip_frac_s1,
    input logic [ 4:0] eng_lo_index_s1,
    input logic [31:0] eng_frac_s4,
    input logic [31:0] eng_ctx_cfg_s4,
    input logic        eng_ctx_wipe_s4,
    input logic        eng_ctx_polarity_s4,
    input logic [ 4:0] cg_win_pilot,
    input logic [ 4:0] cg_win_pilot_valid,
    input logic [ 4:0] cg_win_data,
    input logic [ 4:0] cg_win_data_valid,
    input logic        cg_sec_pilot,
    input logic        cg_sec_data,
    input logic [ 2:0] eng_slot_s4,
    input logic        eng_pilot_fresh_s4,
    input logic        eng_data_fresh_s4,
    input logic [ 2:0] eng_slot_s5
);

  M061_pair #(
      .NUM_INPUTS(6)
  ) u_six (
      .clk                (clk),
      .go_s0              (go_s0),
      .eng_input_s0       (eng_input_s0),
      .eng_taps_s0        (eng_taps_s0),
      .eng_proc_i         (eng_proc_i),
      .eng_proc_q         (eng_proc_q),
      .eng_proc_blank     (eng_proc_blank),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_frac_s4        (eng_frac_s4),
      .eng_ctx_cfg_s4     (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4    (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4(eng_ctx_polarity_s4),
      .cg_win_pilot       (cg_win_pilot),
      .cg_win_pilot_valid (cg_win_pilot_valid),
      .cg_win_data        (cg_win_data),
      .cg_win_data_valid  (cg_win_data_valid),
      .cg_sec_pilot       (cg_sec_pilot),
      .cg_sec_data        (cg_sec_data),
      .eng_slot_s4        (eng_slot_s4),
      .eng_pilot_fresh_s4 (eng_pilot_fresh_s4),
      .eng_data_fresh_s4  (eng_data_fresh_s4),
      .eng_slot_s5        (eng_slot_s5)
  );

  M061_pair #(
      .NUM_INPUTS(4)
  ) u_four (
      .clk                (clk),
      .go_s0              (go_s0),
      .eng_input_s0       (eng_input_s0),
      .eng_taps_s0        (eng_taps_s0),
      .eng_proc_i         (eng_proc_i),
      .eng_proc_q         (eng_proc_q),
      .eng_proc_blank     (eng_proc_blank),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_frac_s4        (eng_frac_s4),
      .eng_ctx_cfg_s4     (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4    (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4(eng_ctx_polarity_s4),
      .cg_win_pilot       (cg_win_pilot),
      .cg_win_pilot_valid (cg_win_pilot_valid),
      .cg_win_data        (cg_win_data),
      .cg_win_data_valid  (cg_win_data_valid),
      .cg_sec_pilot       (cg_sec_pilot),
      .cg_sec_data        (cg_sec_data),
      .eng_slot_s4        (eng_slot_s4),
      .eng_pilot_fresh_s4 (eng_pilot_fresh_s4),
      .eng_data_fresh_s4  (eng_data_fresh_s4),
      .eng_slot_s5        (eng_slot_s5)
  );

endmodule

// One build's pair of wipe-off and accumulator units
module M061_pair #(
    parameter int NUM_INPUTS = 6
) (
    input logic        clk,
    input logic        go_s0,
    input logic [ 2:0] eng_input_s0,
    input logic [39:0] eng_taps_s0,
    input logic [35:0] eng_proc_i,
    input logic [35:0] eng_proc_q,
    input logic [ 5:0] eng_proc_blank,
    input logic [ 5:0] eng_chip_frac_s1,
    input logic [ 4:0] eng_lo_index_s1,
    input logic [31:0] eng_frac_s4,
    input logic [31:0] eng_ctx_cfg_s4,
    input logic        eng_ctx_wipe_s4,
    input logic        eng_ctx_polarity_s4,
    input logic [ 4:0] cg_win_pilot,
    input logic [ 4:0] cg_win_pilot_valid,
    input logic [ 4:0] cg_win_data,
    input logic [ 4:0] cg_win_data_valid,
    input logic        cg_sec_pilot,
    input logic        cg_sec_data,
    input logic [ 2:0] eng_slot_s4,
    input logic        eng_pilot_fresh_s4,
    input logic        eng_data_fresh_s4,
    input logic [ 2:0] eng_slot_s5
);

  `include "jnd_defs.vh"

  // Stage 5 is active five cycles after an active stage 0
  logic [4:0] go_q = '0;
  always_ff @(posedge clk) go_q <= {go_q[3:0], go_s0};
  wire  eng_active_s5 = go_q[4];

  logic active_s6 = 1'b0;
  always_ff @(posedge clk) active_s6 <= eng_active_s5;

  // An active stage 0 selects an input of the build
  always_comb begin
    if (go_s0) assume (int'(eng_input_s0) < NUM_INPUTS);
  end

  logic                       ref_blank_s5;
  logic [ NUM_ACC*WIPE_W-1:0] ref_value_i_s5;
  logic [ NUM_ACC*WIPE_W-1:0] ref_value_q_s5;
  logic [NUM_ACC*2*ACC_W-1:0] ref_sum_s6;
  logic [        NUM_ACC-1:0] ref_sat_s6;
  logic [  BLANK_COUNT_W-1:0] ref_blank_count_s6;
  logic                       mut_blank_s5;
  logic [ NUM_ACC*WIPE_W-1:0] mut_value_i_s5;
  logic [ NUM_ACC*WIPE_W-1:0] mut_value_q_s5;
  logic [NUM_ACC*2*ACC_W-1:0] mut_sum_s6;
  logic [        NUM_ACC-1:0] mut_sat_s6;
  logic [  BLANK_COUNT_W-1:0] mut_blank_count_s6;

  jnd_engine_wipe #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_ref_wipe (
      .clk                (clk),
      .eng_input_s0       (eng_input_s0),
      .eng_taps_s0        (eng_taps_s0),
      .eng_proc_i         (eng_proc_i),
      .eng_proc_q         (eng_proc_q),
      .eng_proc_blank     (eng_proc_blank),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_frac_s4        (eng_frac_s4),
      .eng_ctx_cfg_s4     (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4    (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4(eng_ctx_polarity_s4),
      .cg_win_pilot       (cg_win_pilot),
      .cg_win_pilot_valid (cg_win_pilot_valid),
      .cg_win_data        (cg_win_data),
      .cg_win_data_valid  (cg_win_data_valid),
      .cg_sec_pilot       (cg_sec_pilot),
      .cg_sec_data        (cg_sec_data),
      .eng_blank_s5       (ref_blank_s5),
      .eng_value_i_s5     (ref_value_i_s5),
      .eng_value_q_s5     (ref_value_q_s5)
  );

  jnd_engine_wipe_mutant #(
      .NUM_INPUTS(NUM_INPUTS)
  ) u_mut_wipe (
      .clk                (clk),
      .eng_input_s0       (eng_input_s0),
      .eng_taps_s0        (eng_taps_s0),
      .eng_proc_i         (eng_proc_i),
      .eng_proc_q         (eng_proc_q),
      .eng_proc_blank     (eng_proc_blank),
      .eng_chip_frac_s1   (eng_chip_frac_s1),
      .eng_lo_index_s1    (eng_lo_index_s1),
      .eng_frac_s4        (eng_frac_s4),
      .eng_ctx_cfg_s4     (eng_ctx_cfg_s4),
      .eng_ctx_wipe_s4    (eng_ctx_wipe_s4),
      .eng_ctx_polarity_s4(eng_ctx_polarity_s4),
      .cg_win_pilot       (cg_win_pilot),
      .cg_win_pilot_valid (cg_win_pilot_valid),
      .cg_win_data        (cg_win_data),
      .cg_win_data_valid  (cg_win_data_valid),
      .cg_sec_pilot       (cg_sec_pilot),
      .cg_sec_data        (cg_sec_data),
      .eng_blank_s5       (mut_blank_s5),
      .eng_value_i_s5     (mut_value_i_s5),
      .eng_value_q_s5     (mut_value_q_s5)
  );

  jnd_engine_acc u_ref_acc (
      .clk               (clk),
      .eng_slot_s4       (eng_slot_s4),
      .eng_pilot_fresh_s4(eng_pilot_fresh_s4),
      .eng_data_fresh_s4 (eng_data_fresh_s4),
      .eng_active_s5     (eng_active_s5),
      .eng_slot_s5       (eng_slot_s5),
      .eng_blank_s5      (ref_blank_s5),
      .eng_value_i_s5    (ref_value_i_s5),
      .eng_value_q_s5    (ref_value_q_s5),
      .eng_sum_s6        (ref_sum_s6),
      .eng_sat_s6        (ref_sat_s6),
      .eng_blank_count_s6(ref_blank_count_s6)
  );

  jnd_engine_acc u_mut_acc (
      .clk               (clk),
      .eng_slot_s4       (eng_slot_s4),
      .eng_pilot_fresh_s4(eng_pilot_fresh_s4),
      .eng_data_fresh_s4 (eng_data_fresh_s4),
      .eng_active_s5     (eng_active_s5),
      .eng_slot_s5       (eng_slot_s5),
      .eng_blank_s5      (mut_blank_s5),
      .eng_value_i_s5    (mut_value_i_s5),
      .eng_value_q_s5    (mut_value_q_s5),
      .eng_sum_s6        (mut_sum_s6),
      .eng_sat_s6        (mut_sat_s6),
      .eng_blank_count_s6(mut_blank_count_s6)
  );

  // One state at the start
  logic started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    if (!started) begin
      assume (u_ref_wipe.eng_si_s1 == u_mut_wipe.eng_si_s1);
      assume (u_ref_wipe.eng_sq_s1 == u_mut_wipe.eng_sq_s1);
      assume (u_ref_wipe.eng_blank_s1 == u_mut_wipe.eng_blank_s1);
      assume (u_ref_wipe.eng_taps_s1 == u_mut_wipe.eng_taps_s1);
      assume (u_ref_wipe.eng_blank_s2 == u_mut_wipe.eng_blank_s2);
      assume (u_ref_wipe.eng_blank_s3 == u_mut_wipe.eng_blank_s3);
      assume (u_ref_wipe.eng_blank_s4 == u_mut_wipe.eng_blank_s4);
      assume (u_ref_wipe.eng_wipe_i_s2 == u_mut_wipe.eng_wipe_i_s2);
      assume (u_ref_wipe.eng_wipe_q_s2 == u_mut_wipe.eng_wipe_q_s2);
      assume (u_ref_wipe.eng_wipe_i_s3 == u_mut_wipe.eng_wipe_i_s3);
      assume (u_ref_wipe.eng_wipe_q_s3 == u_mut_wipe.eng_wipe_q_s3);
      assume (u_ref_wipe.eng_wipe_i_s4 == u_mut_wipe.eng_wipe_i_s4);
      assume (u_ref_wipe.eng_wipe_q_s4 == u_mut_wipe.eng_wipe_q_s4);
      assume (u_ref_wipe.eng_tap_index_s2 == u_mut_wipe.eng_tap_index_s2);
      assume (u_ref_wipe.eng_tap_index_s3 == u_mut_wipe.eng_tap_index_s3);
      assume (u_ref_wipe.eng_tap_index_s4 == u_mut_wipe.eng_tap_index_s4);
      assume (u_ref_wipe.eng_tap_half_s2 == u_mut_wipe.eng_tap_half_s2);
      assume (u_ref_wipe.eng_tap_half_s3 == u_mut_wipe.eng_tap_half_s3);
      assume (u_ref_wipe.eng_tap_half_s4 == u_mut_wipe.eng_tap_half_s4);
      assume (ref_blank_s5 == mut_blank_s5);
      assume (ref_value_i_s5 == mut_value_i_s5);
      assume (ref_value_q_s5 == mut_value_q_s5);
      for (int slot = 0; slot < SLOTS_PER_ENGINE; slot++) begin
        assume (u_ref_acc.eng_slot_acc[slot] == u_mut_acc.eng_slot_acc[slot]);
        assume (u_ref_acc.eng_slot_sat[slot] == u_mut_acc.eng_slot_sat[slot]);
        assume (u_ref_acc.eng_slot_blank[slot] == u_mut_acc.eng_slot_blank[slot]);
      end
      assume (u_ref_acc.eng_base_low_s5 == u_mut_acc.eng_base_low_s5);
      assume (u_ref_acc.eng_base_high_s5 == u_mut_acc.eng_base_high_s5);
      assume (u_ref_acc.eng_base_inc_s5 == u_mut_acc.eng_base_inc_s5);
      assume (u_ref_acc.eng_base_dec_s5 == u_mut_acc.eng_base_dec_s5);
      assume (u_ref_acc.eng_base_max_s5 == u_mut_acc.eng_base_max_s5);
      assume (u_ref_acc.eng_base_min_s5 == u_mut_acc.eng_base_min_s5);
      assume (u_ref_acc.eng_sat_base_s5 == u_mut_acc.eng_sat_base_s5);
      assume (u_ref_acc.eng_blank_base_s5 == u_mut_acc.eng_blank_base_s5);
      assume (ref_sum_s6 == mut_sum_s6);
      assume (ref_sat_s6 == mut_sat_s6);
      assume (ref_blank_count_s6 == mut_blank_count_s6);
    end
  end

  always_comb begin
    if (started) begin
      // Wipe-off: the samples and values agree, and the blank flags only where
      // the select was not that of an active stage 0
      assert (u_ref_wipe.eng_si_s1 == u_mut_wipe.eng_si_s1);
      assert (u_ref_wipe.eng_sq_s1 == u_mut_wipe.eng_sq_s1);
      if (u_ref_wipe.eng_blank_s1 != u_mut_wipe.eng_blank_s1) begin
        assert (!go_q[0] && u_ref_wipe.eng_si_s1 == '0 && u_ref_wipe.eng_sq_s1 == '0);
      end
      assert (u_ref_wipe.eng_blank_s2 == u_mut_wipe.eng_blank_s2 || !go_q[1]);
      assert (u_ref_wipe.eng_blank_s3 == u_mut_wipe.eng_blank_s3 || !go_q[2]);
      assert (u_ref_wipe.eng_blank_s4 == u_mut_wipe.eng_blank_s4 || !go_q[3]);
      assert (ref_blank_s5 == mut_blank_s5 || !eng_active_s5);
      assert (u_ref_wipe.eng_wipe_i_s2 == u_mut_wipe.eng_wipe_i_s2);
      assert (u_ref_wipe.eng_wipe_q_s2 == u_mut_wipe.eng_wipe_q_s2);
      assert (u_ref_wipe.eng_wipe_i_s3 == u_mut_wipe.eng_wipe_i_s3);
      assert (u_ref_wipe.eng_wipe_q_s3 == u_mut_wipe.eng_wipe_q_s3);
      assert (u_ref_wipe.eng_wipe_i_s4 == u_mut_wipe.eng_wipe_i_s4);
      assert (u_ref_wipe.eng_wipe_q_s4 == u_mut_wipe.eng_wipe_q_s4);
      assert (u_ref_wipe.eng_taps_s1 == u_mut_wipe.eng_taps_s1);
      assert (u_ref_wipe.eng_tap_index_s2 == u_mut_wipe.eng_tap_index_s2);
      assert (u_ref_wipe.eng_tap_index_s3 == u_mut_wipe.eng_tap_index_s3);
      assert (u_ref_wipe.eng_tap_index_s4 == u_mut_wipe.eng_tap_index_s4);
      assert (u_ref_wipe.eng_tap_half_s2 == u_mut_wipe.eng_tap_half_s2);
      assert (u_ref_wipe.eng_tap_half_s3 == u_mut_wipe.eng_tap_half_s3);
      assert (u_ref_wipe.eng_tap_half_s4 == u_mut_wipe.eng_tap_half_s4);
      assert (ref_value_i_s5 == mut_value_i_s5);
      assert (ref_value_q_s5 == mut_value_q_s5);

      // Accumulators: every slot, and stage 6 after an active stage 5
      for (int slot = 0; slot < SLOTS_PER_ENGINE; slot++) begin
        assert (u_ref_acc.eng_slot_acc[slot] == u_mut_acc.eng_slot_acc[slot]);
        assert (u_ref_acc.eng_slot_sat[slot] == u_mut_acc.eng_slot_sat[slot]);
        assert (u_ref_acc.eng_slot_blank[slot] == u_mut_acc.eng_slot_blank[slot]);
      end
      assert (u_ref_acc.eng_blank_base_s5 == u_mut_acc.eng_blank_base_s5);
      assert (u_ref_acc.eng_base_low_s5 == u_mut_acc.eng_base_low_s5);
      assert (u_ref_acc.eng_base_high_s5 == u_mut_acc.eng_base_high_s5);
      assert (u_ref_acc.eng_base_inc_s5 == u_mut_acc.eng_base_inc_s5);
      assert (u_ref_acc.eng_base_dec_s5 == u_mut_acc.eng_base_dec_s5);
      assert (u_ref_acc.eng_base_max_s5 == u_mut_acc.eng_base_max_s5);
      assert (u_ref_acc.eng_base_min_s5 == u_mut_acc.eng_base_min_s5);
      assert (u_ref_acc.eng_sat_base_s5 == u_mut_acc.eng_sat_base_s5);
      assert (ref_sum_s6 == mut_sum_s6);
      assert (ref_sat_s6 == mut_sat_s6);
      if (active_s6) begin
        assert (ref_blank_count_s6 == mut_blank_count_s6);
      end
    end
  end

endmodule
