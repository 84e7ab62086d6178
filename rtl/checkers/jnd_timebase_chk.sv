// Checker bound into jnd_timebase
module jnd_timebase_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        tb_tick,
    input logic [ 2:0] tb_phase,
    input logic [63:0] tb_sample_count,
    input logic [63:0] tb_cycle_count,
    input logic        tb_epoch,
    input logic        tb_epoch_tick,
    input logic        time_mark,
    input logic [63:0] tb_tmark_cycle,
    input logic [31:0] tb_tmark_count,
    input logic        tb_tmark_event,
    input logic        pps,
    input logic        host_pps_enable
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sample grid
  a_first_cycle :
  assert property (!$past(rst_n) |-> tb_cycle_count == 64'd0)
  else $error("jnd_timebase %m: cycle count %0d in the first cycle after reset", tb_cycle_count);

  a_cycle_step :
  assert property ($past(rst_n) |-> tb_cycle_count == $past(tb_cycle_count) + 64'd1)
  else $error("jnd_timebase %m: cycle count did not step by one");

  a_grid :
  assert property (tb_phase == tb_cycle_count[2:0] && tb_tick == (tb_phase == 3'd0) &&
                   tb_sample_count == (tb_cycle_count >> 3))
  else $error("jnd_timebase %m: phase, tick or sample count off the cycle count");

  // Epoch
  a_epoch_tick_on_tick :
  assert property (tb_epoch_tick |-> tb_tick && tb_epoch)
  else $error("jnd_timebase %m: epoch tick away from a sample tick");

  a_epoch_starts_on_tick :
  assert property ($rose(tb_epoch) |-> tb_epoch_tick)
  else $error("jnd_timebase %m: epoch level rose without the epoch tick");

  a_epoch_eight_cycles :
  assert property (tb_epoch_tick |-> tb_epoch [* 8] ##1 !tb_epoch)
  else $error("jnd_timebase %m: epoch level did not last exactly one sample");

  // Time mark
  a_tmark_count :
  assert property ($past(
      rst_n
  ) |-> tb_tmark_count == ((tb_tmark_event && $past(
      tb_tmark_count
  ) != 32'hFFFF_FFFF) ? $past(
      tb_tmark_count
  ) + 32'd1 : $past(
      tb_tmark_count
  )))
  else $error("jnd_timebase %m: time-mark count does not follow its events");

  a_tmark_event_single :
  assert property (tb_tmark_event |=> !tb_tmark_event)
  else $error("jnd_timebase %m: time-mark event longer than one cycle");

  // A mark that rises in cycle c is sampled low at edge c + 1, high at edge
  // c + 2, and shows its event in cycle c + 4. Reset releases at edge 1, so no
  // mark starts from a sample taken earlier, and the reset history is compared
  // with === since it can reach back before time 0. The pin is read as the
  // clock samples it, so a bench must not move it on a rising edge.
  a_tmark_rise :
  assert property (tb_tmark_event == ($past(
      rst_n, 4
  ) === 1'b1 && $past(
      time_mark, 4
  ) && !$past(
      time_mark, 5
  )))
  else $error("jnd_timebase %m: time-mark event %b off the pin's rises", $sampled(tb_tmark_event));

  a_tmark_cycle :
  assert property (tb_tmark_event |-> tb_tmark_cycle == tb_cycle_count - 64'd4)
  else $error("jnd_timebase %m: TMARK is not four cycles before its event");

  // PPS
  a_pps_off_when_disabled :
  assert property ($past(rst_n, 2) && !$past(host_pps_enable, 2) |-> !pps)
  else $error("jnd_timebase %m: PPS high while disabled");

  a_pps_known :
  assert property (!$isunknown({pps, tb_epoch, tb_epoch_tick, tb_tmark_event}))
  else $error("jnd_timebase %m: control output unknown");

endmodule
