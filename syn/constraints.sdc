# Core clock and port timing for the block or any unit laid out alone.
# ASAP7 libraries count time in picoseconds and capacitance in femtofarads.

set clk_period 2220
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Port budgets
# Each side of a port gets 30 % of the period. Not every port is registered:
# the code RAMs' readies and the loop's prof_rdata follow their inputs in the
# same cycle, and jnd_top ORs the engines' and units' answers to the host. So a
# unit layout does not prove the paths between units, and only the full-size
# synthesis times them. Inputs change no sooner than 20 ps after the edge and
# outputs must hold for 20 ps, which keeps hold checked at the fast corner.
set io_max [expr {$clk_period * 0.3}]
set io_min 20
set data_inputs [lsearch -inline -all -not -exact [all_inputs] $clk_port]

set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Asynchronous inputs
# The time mark comes from outside any clock and enters through a two-flop
# synchronizer, so its path to the first flop is not timed. Units laid out
# alone have no such port, hence the check.
set time_mark_ports [get_ports -quiet time_mark]
if {[llength $time_mark_ports] > 0} {
  set_false_path -from $time_mark_ports
}

# Reset before placement
# The reset fans out to every register and is only buffered once the design is
# placed, so recovery and removal figures taken earlier describe an unbuffered
# net and would send synthesis and the resizer after it. We cut the reset port
# here and reset_timing.tcl takes the cut back before clock tree synthesis, so
# the placed and routed timing checks recovery and removal in full.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
