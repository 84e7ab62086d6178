// Checker bound into every jnd_cond
module jnd_cond_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_tick,
    input logic [ 2:0] tb_phase,
    input logic        fe_strobe,
    input logic [ 5:0] cond_i,
    input logic [ 5:0] cond_q,
    input logic        cond_blank,
    input logic [ 2:0] cond_strobe_phase,
    input logic        cond_strobe_seen,
    input logic [15:0] cond_miss_count,
    input logic [15:0] cond_double_count,
    input logic        cond_ev_phase,
    input logic        cond_ev_miss,
    input logic        cond_ev_double
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Conditioned sample
  a_sample_on_tick :
  assert property ($past(rst_n) && !tb_tick |-> $stable({cond_i, cond_q, cond_blank}))
  else $error("jnd_cond %m: conditioned sample changed away from the tick");

  a_blank_is_zero :
  assert property (cond_blank |-> cond_i == 6'd0 && cond_q == 6'd0)
  else $error("jnd_cond %m: blanked sample %0d,%0d is not zero", cond_i, cond_q);

  a_sample_known :
  assert property (!$isunknown({cond_i, cond_q, cond_blank}))
  else $error("jnd_cond %m: conditioned sample unknown");

  // Strobe phase register
  a_phase_from_strobe :
  assert property ($past(
      rst_n
  ) && $past(
      fe_strobe
  ) |-> cond_strobe_phase == $past(
      tb_phase
  ) && cond_strobe_seen)
  else
    $error(
        "jnd_cond %m: phase register %0d after a strobe at phase %0d",
        cond_strobe_phase,
        $past(
            tb_phase
        )
    );

  a_phase_moves_on_strobe :
  assert property ($past(
      rst_n
  ) && cond_strobe_phase != $past(
      cond_strobe_phase
  ) |-> $past(
      fe_strobe
  ))
  else $error("jnd_cond %m: phase register moved without a strobe");

  a_phase_event :
  assert property ($past(
      rst_n
  ) |-> cond_ev_phase == ($past(
      cond_strobe_seen
  ) && cond_strobe_phase != $past(
      cond_strobe_phase
  )))
  else $error("jnd_cond %m: phase event %b does not match the register change", cond_ev_phase);

  a_seen_holds :
  assert property ($past(rst_n) && $past(cond_strobe_seen) |-> cond_strobe_seen)
  else $error("jnd_cond %m: strobe-seen flag dropped without reset");

  // Missing and double strobes
  a_miss_after_tick :
  assert property ($past(rst_n) && cond_ev_miss |-> $past(tb_tick) && $past(cond_strobe_seen))
  else $error("jnd_cond %m: missing-strobe event away from a tick or before the first strobe");

  a_double_after_strobe :
  assert property ($past(rst_n) && cond_ev_double |-> $past(fe_strobe) && !$past(tb_tick))
  else $error("jnd_cond %m: double-strobe event without a strobe inside a period");

  a_miss_count :
  assert property ($past(
      rst_n
  ) |-> cond_miss_count == ((cond_ev_miss && $past(
      cond_miss_count
  ) != 16'hFFFF) ? $past(
      cond_miss_count
  ) + 16'd1 : $past(
      cond_miss_count
  )))
  else $error("jnd_cond %m: missing-strobe count %0d does not follow its events", cond_miss_count);

  a_double_count :
  assert property ($past(
      rst_n
  ) |-> cond_double_count == ((cond_ev_double && $past(
      cond_double_count
  ) != 16'hFFFF) ? $past(
      cond_double_count
  ) + 16'd1 : $past(
      cond_double_count
  )))
  else $error("jnd_cond %m: double-strobe count %0d does not follow its events", cond_double_count);

  a_no_count_before_strobe :
  assert property (!cond_strobe_seen |-> cond_miss_count == 16'd0 && cond_double_count == 16'd0)
  else $error("jnd_cond %m: strobe errors counted before the first strobe");

endmodule
