# Parts keep the ports of their RTL through layout
#
# Kept modules get no new ports, so each part can be proved at the ports of its
# own RTL. The setting is stored in the design and holds for every later step.
set_opt_config -keep_module_ports 1

# The floorplan step removes logic that nothing reads, which includes the cone
# behind a part output that no other part reads. That would leave the output
# undriven and the part unlike its RTL, so the drivers of such outputs are
# marked dont_touch here.
set block [ord::get_db_block]
set kept 0
foreach module_inst [[$block getTopModule] getChildren] {
  foreach port [[$module_inst getMaster] getModBTerms] {
    if {[$port getIoType] ne "OUTPUT" || [$port getModNet] eq "NULL"} {
      continue
    }
    foreach pin [[$port getModNet] getITerms] {
      if {![$pin isOutputSignal] || [$pin getNet] eq "NULL"} {
        continue
      }
      set loads [llength [[$pin getNet] getBTerms]]
      foreach other [[$pin getNet] getITerms] {
        if {[$other isInputSignal]} {
          incr loads
        }
      }
      if {$loads == 0} {
        [$pin getInst] setDoNotTouch 1
        incr kept
      }
    }
  }
}
puts "keep_module_ports.tcl: $kept drivers of unread part outputs kept"
