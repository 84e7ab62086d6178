# One side of the open equivalence check as AIGER, chosen by LEC_SIDE (rtl or netlist)

yosys -import

proc setting {name} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    puts stderr "lec_aiger.tcl: $name is not set"
    exit 2
  }
  return $::env($name)
}

set side [setting LEC_SIDE]
set top [setting LEC_TOP]
set out [setting LEC_OUT]
set macro_models [setting LEC_MACRO_MODELS]

# Macros as black boxes
foreach model $macro_models {
  read_verilog -lib $model
}

# Design
if {$side eq "rtl"} {
  set slang_options [list -F [setting LEC_FILE_LIST] --top $top]
  if {[info exists ::env(LEC_PARAMETERS)]} {
    foreach assignment $::env(LEC_PARAMETERS) {
      lappend slang_options -G $assignment
    }
  }
  read_slang {*}$slang_options
  hierarchy -top $top
  yosys proc
  opt_clean
  memory
  opt
} elseif {$side eq "netlist"} {
  foreach library [setting LEC_LIBS] {
    read_liberty -ignore_miss_func $library
  }
  read_verilog [setting LEC_NETLIST]
  hierarchy -top $top
  flatten -noscopeinfo
} else {
  puts stderr "lec_aiger.tcl: LEC_SIDE must be rtl or netlist"
  exit 2
}
tee -o $out.cells.txt stat

# Macro outputs become inputs and macro inputs outputs, named instance.pin
expose -evert $top/t:fake*

# Down to an and-inverter graph, with the resets made synchronous
async2sync
dffunmap
techmap
opt -fast
setundef -undriven -zero
setundef -zero

# Both sides start with every register at 0. The ASAP7 flip-flops hold the
# complement of D (their Liberty state is IQN), so on the netlist side that
# state starts at 1.
if {$side eq "netlist"} {
  setundef -init -one
}
zinit -all
dffunmap
aigmap
opt_clean
write_aiger -zinit -symbols $out
