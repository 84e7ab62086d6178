// Checker bound into every jnd_blanker
module jnd_blanker_chk #(
    parameter int DELAY = 128
) (
    input logic         clk,
    input logic         rst_n,
    input logic         tb_tick,
    input logic [  7:0] step_q,
    input logic [  5:0] cond_i,
    input logic [  5:0] cond_q,
    input logic         cond_blank,
    input logic [  5:0] blank_out_i,
    input logic [  5:0] blank_out_q,
    input logic         blank_out_flag,
    input logic         out_own_q,
    input logic [126:0] own_line_q,
    input logic [  6:0] filled_q,
    input logic [ 31:0] count_q,
    input logic [ 13:0] run_q,
    input logic [ 26:0] floor_q,
    input logic         enable_q,
    input logic [ 17:0] train_q,
    input logic         detect_q,
    input logic         blank_ev_sat,
    input logic         blank_rsp_valid,
    input logic         blank_rsp_err,
    input logic [ 31:0] blank_rsp_rdata,
    input logic         answer_write_q,
    input logic [  2:0] answer_word_q,
    input logic         commit_valid_q,
    input logic [  2:0] commit_word_q
);

  `include "jnd_defs.vh"

  localparam logic [BLANK_RUN_W-1:0] RUN_MAX = BLANK_RUN_MAX[BLANK_RUN_W-1:0];

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Phase ring
  a_step_onehot :
  assert property ($onehot(step_q))
  else $error("jnd_blanker %m: phase ring %b is not one-hot", step_q);

  a_step_on_tick :
  assert property ($past(rst_n) && tb_tick |-> step_q[0])
  else $error("jnd_blanker %m: phase ring is not at phase 0 on the tick");

  // Presented sample
  a_sample_on_tick :
  assert property ($past(rst_n) && !tb_tick |-> $stable({blank_out_i, blank_out_q, blank_out_flag}))
  else $error("jnd_blanker %m: presented sample changed away from the tick");

  a_blank_is_zero :
  assert property (blank_out_flag |-> blank_out_i == 6'd0 && blank_out_q == 6'd0)
  else $error("jnd_blanker %m: blanked sample %0d,%0d is not zero", blank_out_i, blank_out_q);

  a_sample_known :
  assert property (!$isunknown({blank_out_i, blank_out_q, blank_out_flag}))
  else $error("jnd_blanker %m: presented sample unknown");

  a_own_is_flagged :
  assert property (out_own_q |-> blank_out_flag)
  else $error("jnd_blanker %m: a sample the blanker marked is presented unflagged");

  // Every input sample is presented exactly DELAY ticks later, unchanged or
  // flagged, and a sample flagged upstream stays flagged. A shadow line of the
  // inputs seen on the ticks since reset gives the expected sample.
  logic [12:0] shadow       [DELAY];
  int          tick_count;
  logic [12:0] shadow_entry;

  assign shadow_entry = shadow[tick_count%DELAY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count <= 0;
    end else if (tb_tick) begin
      shadow[tick_count%DELAY] <= {cond_blank, cond_i, cond_q};
      tick_count <= tick_count + 1;
    end
  end

  a_start_blanked :
  assert property (tb_tick && tick_count < DELAY |-> blank_out_flag && !out_own_q)
  else
    $error(
        "jnd_blanker %m: sample %0d after reset is not a blanked zero, or is counted", tick_count
    );

  a_delay_exact :
  assert property (tb_tick && tick_count >= DELAY && !blank_out_flag |->
      {blank_out_i, blank_out_q} == shadow_entry[11:0] && !shadow_entry[12])
  else
    $error(
        "jnd_blanker %m: tick %0d presents %h, not the input of %0d ticks before (%h)",
        tick_count,
        {
          blank_out_flag, blank_out_i, blank_out_q
        },
        DELAY,
        shadow_entry
    );

  // Marks never cover entries that hold no sample since reset
  a_marks_filled :
  assert property ((own_line_q >> filled_q) == '0)
  else $error("jnd_blanker %m: a mark lies beyond the %0d samples since reset", filled_q);

  // Count and its saturation event
  a_count_steps :
  assert property ($past(
      rst_n
  ) && count_q != $past(
      count_q
  ) |-> ($past(
      step_q[6]
  ) && count_q == $past(
      count_q
  ) + 1) || $past(
      step_q[7]
  ))
  else
    $error(
        "jnd_blanker %m: count moved from %0d to %0d outside its steps", $past(count_q), count_q
    );

  a_event_at_max :
  assert property ($past(
      rst_n
  ) && blank_ev_sat |-> count_q == 32'hFFFF_FFFF && $past(
      count_q
  ) == 32'hFFFF_FFFE)
  else $error("jnd_blanker %m: saturation event with the count at %0d", count_q);

  // Excess count and the estimate. A sample the blanker marked may update the
  // floor only while the excess count is at its limit.
  a_run_bounded :
  assert property (run_q <= RUN_MAX)
  else $error("jnd_blanker %m: excess count %0d beyond its limit", run_q);

  a_run_steps :
  assert property ($past(
      rst_n
  ) && run_q != $past(
      run_q
  ) |-> $past(
      step_q[6]
  ) && (run_q == $past(
      run_q
  ) + 1'b1 || run_q == $past(
      run_q
  ) - 1'b1))
  else $error("jnd_blanker %m: excess count moved from %0d to %0d", $past(run_q), run_q);

  a_marked_floor_held :
  assert property ($past(
      rst_n
  ) && $past(
      step_q[6] && out_own_q && run_q != RUN_MAX
  ) |-> floor_q == $past(
      floor_q
  ))
  else $error("jnd_blanker %m: a marked sample updated the floor below the excess limit");

  // Training. The crossing read by the marking step was decided in phase 4,
  // when the training count had the value it still holds in phase 5. Every
  // turn of the enable from clear to set loads the count in the same edge.
  a_no_crossing_in_training :
  assert property (step_q[5] && detect_q |-> train_q == '0)
  else $error("jnd_blanker %m: a crossing with the training count at %0d", train_q);

  a_enable_trains :
  assert property ($past(rst_n) && $rose(enable_q) |-> $onehot(train_q) && train_q >= 18'd4)
  else $error("jnd_blanker %m: the enable was set with the training count at %0d", train_q);

  // Register answers. A write is taken only with its own answer, and the
  // answer and commit registers are known from the first cycle out of reset.
  a_write_answered :
  assert property (answer_write_q |-> blank_rsp_valid && !blank_rsp_err)
  else $error("jnd_blanker %m: write taken without an answer");

  a_commit_known :
  assert property (!$isunknown({answer_write_q, answer_word_q, commit_valid_q, commit_word_q}))
  else $error("jnd_blanker %m: answer or commit register unknown");

  a_rdata_idle_zero :
  assert property (!blank_rsp_valid |-> blank_rsp_rdata == 32'd0)
  else $error("jnd_blanker %m: read data %h outside an answer", blank_rsp_rdata);

endmodule
