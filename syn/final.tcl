source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

# the flow's final report times the routed design with the extracted
# parasitics, so the same file is read here
read_spef $::env(RESULTS_DIR)/6_final.spef

set summary [open $::env(TRG_REPORT_DIR)/final.txt w]
foreach corner $::env(CORNERS) {
  puts $summary [format "corner %s setup_ws %.1f setup_tns %.1f hold_ws %.1f hold_tns %.1f" $corner \
    [sta::worst_slack -corner $corner -max] [sta::total_negative_slack -corner $corner -max] \
    [sta::worst_slack -corner $corner -min] [sta::total_negative_slack -corner $corner -min]]
}

# signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [lsearch -exact {POWER GROUND} [$net getSigType]] >= 0 } {
    continue
  }
  if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
    continue
  }
  incr nets
  if { [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts $summary "nets $nets unrouted $unrouted"
close $summary
