source $::env(SCRIPTS_DIR)/load.tcl

# OpenSTA gives every port input delay a tag of its own but hashes these tags
# alike, so the arrival search grows with the square of the number of
# constrained inputs and does not finish on the 53,321 inputs of
# trg_bps_window. Each input delay is therefore timed as a path delay from its
# port, one per distinct value. With one clock and rising-edge registers the
# required times stay the same.
proc port_delays_as_path_delays { sdc_in sdc_out } {
  set format {set_input_delay %s -clock [get_clocks {%[^\}]}] -%s -add_delay [get_ports {%[^\}]}]%n}
  array set ports {}
  set in [open $sdc_in]
  set out [open $sdc_out w]
  while { [gets $in line] >= 0 } {
    if { [scan $line $format value clock bound port end] == 5 && $end == [string length $line]
         && ($bound == "min" || $bound == "max") } {
      lappend ports([list $clock $bound $value]) $port
    } else {
      puts $out $line
    }
  }
  close $in

  foreach key [lsort [array names ports]] {
    lassign $key clock bound value
    set names $ports($key)
    if { $bound == "max" } {
      puts $out "set_max_delay \[expr {\[get_property \[get_clocks {$clock}\] period\] - $value}\] -from \[get_ports {$names}\]"
    } else {
      puts $out "set_min_delay [expr {-$value}] -from \[get_ports {$names}\]"
    }
  }
  close $out
}

port_delays_as_path_delays $::env(RESULTS_DIR)/1_synth.sdc $::env(RESULTS_DIR)/1_synth_sta.sdc
load_design 1_synth.odb 1_synth_sta.sdc

set report_dir $::env(TRG_REPORT_DIR)

# data pins only: resets are not buffered before placement
report_checks -path_delay max -group_path_count 10 -corner WC \
  -fields {slew cap fanout} -digits 1 > $report_dir/paths.rpt
report_checks -path_delay max -group_path_count 10 -corner WC \
  -format end -digits 1 > $report_dir/endpoints.rpt

# unit cells: everything but the wrapper registers, whose names survive
# flattening while the unit's own gates may not
set unit_cells 0
set unit_area 0.0
set all_cells 0
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight] / double($dbu * $dbu)}]
  incr all_cells
  set name [$inst getName]
  if { ![string match "in_q*" $name] && ![string match "out_bits*" $name] } {
    incr unit_cells
    set unit_area [expr {$unit_area + $area}]
  }
}

# worst path by its register cells
proc cell_of { pin } {
  set name [get_full_name $pin]
  if { [string first / $name] >= 0 } {
    set name [file dirname $name]
  }
  regsub {\$_[A-Z0-9_]*_$} $name {} name
  return $name
}

# read the names at once, a later timing query frees the path
set worst_start -
set worst_end -
foreach path_end [find_timing_paths -path_delay max -group_path_count 1 -sort_by_slack -corner WC] {
  set worst_start [cell_of [get_property $path_end startpoint]]
  set worst_end [cell_of [get_property $path_end endpoint]]
}

set summary [open $report_dir/sta.txt w]
puts $summary "cells $all_cells"
puts $summary "unit_cells $unit_cells"
puts $summary [format "unit_area %.1f" $unit_area]
puts $summary [format "worst_slack %.1f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
puts $summary [format "tns %.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]
puts $summary "worst_start $worst_start"
puts $summary "worst_end $worst_end"
close $summary
