# Synthesis of one top from a build file list, with timing reports

proc usage {message} {
  puts stderr "synth.tcl: $message"
  exit 2
}

# Options
array set option {-threads 1 -macro-libs {} -stages {} -parameters {} -blackbox {}}
foreach {name value} $argv {
  if {$name ni {-top -list -sdc -out -threads -libs -macro-libs -stages -parameters -blackbox}} {
    usage "unknown option $name"
  }
  set option($name) $value
}
foreach name {-top -list -sdc -out -libs} {
  if {![info exists option($name)]} {
    usage "missing $name"
  }
}

# File list: -F lists, +incdir+, -G and plain files, paths relative to the list
proc read_file_list {path} {
  global sources include_dirs parameters
  if {![file readable $path]} {
    usage "cannot read file list $path"
  }
  set dir [file dirname [file normalize $path]]
  set channel [open $path r]
  set text [read $channel]
  close $channel
  regsub -all {//[^\n]*} $text {} text
  set words [regexp -all -inline {\S+} $text]
  for {set index 0} {$index < [llength $words]} {incr index} {
    set word [lindex $words $index]
    if {$word eq "-F"} {
      incr index
      read_file_list [file join $dir [lindex $words $index]]
    } elseif {[string match {+incdir+*} $word]} {
      foreach folder [lrange [split $word +] 2 end] {
        if {$folder ne ""} {
          lappend include_dirs [file join $dir $folder]
        }
      }
    } elseif {[string match {-G*} $word]} {
      set assignment [string range $word 2 end]
      if {$assignment eq ""} {
        incr index
        set assignment [lindex $words $index]
      }
      lappend parameters $assignment
    } elseif {[string match {[-+]*} $word]} {
      usage "$path: option $word is not handled here"
    } else {
      lappend sources [file join $dir $word]
    }
  }
}

set sources {}
set include_dirs {}
set parameters {}
read_file_list $option(-list)
foreach assignment $option(-parameters) {
  lappend parameters $assignment
}
if {[llength $sources] == 0} {
  usage "$option(-list) names no sources"
}

# Libraries
foreach library [concat $option(-libs) $option(-macro-libs)] {
  read_liberty $library
}
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}
set_thread_count $option(-threads)

# Registers keep their polarity, which the equivalence check of the layout needs
set_design_rules -same_polarity

# Design
set read_options [list -top $option(-top)]
foreach folder $include_dirs {
  lappend read_options -include $folder
}
foreach assignment $parameters {
  lappend read_options -parameter $assignment
}
# Boxes are named by their parameters, as the equivalence reference names them
foreach module $option(-blackbox) {
  lappend read_options -blackbox $module
}
if {[llength $option(-blackbox)] > 0} {
  lappend read_options -boxes_by_parameters
}
read_rtl {*}$read_options {*}$sources
read_sdc $option(-sdc)

# The stages guide the equivalence check of the netlist and its layout
if {$option(-stages) ne ""} {
  synthesize -effort medium -stages $option(-stages)
} else {
  synthesize -effort medium
}

# Reports
set out $option(-out)
file mkdir $out
report_results > $out/results.rpt
report_worst_slack > $out/worst_slack.rpt
report_checks -path_count 100 -format end > $out/timing_endpoints.rpt
report_checks -path_count 10 > $out/timing_paths.rpt
report_cell_usage > $out/cells.rpt
report_memories > $out/memories.rpt
write_netlist $out/$option(-top).v

set slack [worst_slack]
puts "worst setup slack $slack ps"
if {$slack < 0} {
  puts "setup is missed; the worst paths are in $out/timing_paths.rpt"
  exit 1
}
