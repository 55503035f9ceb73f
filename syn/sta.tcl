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

# APB read path of trg_csr, combinational from paddr, psel, penable and
# pwrite to prdata and pslverr. These fields lead the wrapper buses, so their
# registers hold the top 15 input and top 34 output bits. The delay is taken
# from the launching register output to the capturing register input.
proc data_delays { kind corner from to } {
  set delays {}
  foreach path_end [find_timing_paths -path_delay $kind -corner $corner -from $from -to $to \
                      -group_path_count 2000 -endpoint_path_count 40 -unique_paths_to_endpoint] {
    set points [get_property $path_end points]
    set delay [expr {[get_property [lindex $points end] arrival]
                     - [get_property [lindex $points 0] arrival]}]
    lappend delays [list $delay [cell_of [get_property $path_end endpoint]]]
  }
  if { [llength $delays] == 0 } {
    error "no APB read path at $corner"
  }
  # slack order among equal delays
  return [lsort -real -index 0 [expr {$kind == "max" ? "-decreasing" : "-increasing"}] $delays]
}

set apb_read {}
if { $::env(DESIGN_NAME) == "trg_csr_flat" } {
  set in_width [llength [get_ports in_bits*]]
  set out_width [llength [get_ports out_bits*]]
  set from {}
  for { set bit [expr {$in_width - 15}] } { $bit < $in_width } { incr bit } {
    lappend from {*}[get_pins -quiet "in_q\[$bit\]*/CLK"]
  }
  set to {}
  for { set bit [expr {$out_width - 34}] } { $bit < $out_width } { incr bit } {
    if { $bit != $out_width - 33 } {
      lappend to {*}[get_pins -quiet "out_bits\[$bit\]*/D"]
    }
  }

  report_checks -path_delay min_max -corner WC -from $from -to $to \
    -fields {slew cap fanout} -digits 1 > $report_dir/apb_read.rpt
  report_checks -path_delay min_max -corner BC -from $from -to $to \
    -fields {slew cap fanout} -digits 1 >> $report_dir/apb_read.rpt

  foreach corner {WC BC} {
    set longest [lindex [data_delays max $corner $from $to] 0]
    lappend apb_read [format "apb_read_max_[string tolower $corner] %.1f" [lindex $longest 0]]
    if { $corner == "WC" } {
      regexp {\[([0-9]+)\]} [lindex $longest 1] -> bit
      set bit [expr {$bit - $out_width + 32}]
      lappend apb_read [expr {$bit < 0 ? "apb_read_end pslverr" : "apb_read_end prdata\[$bit\]"}]
    }
    set shortest [lindex [data_delays min $corner $from $to] 0]
    lappend apb_read [format "apb_read_min_[string tolower $corner] %.1f" [lindex $shortest 0]]
  }
}

set summary [open $report_dir/sta.txt w]
puts $summary "cells $all_cells"
puts $summary "unit_cells $unit_cells"
puts $summary [format "unit_area %.1f" $unit_area]
puts $summary [format "worst_slack %.1f" [sta::time_sta_ui [sta::worst_slack_cmd max]]]
puts $summary [format "tns %.1f" [sta::time_sta_ui [sta::total_negative_slack_cmd max]]]
puts $summary "worst_start $worst_start"
puts $summary "worst_end $worst_end"
foreach line $apb_read {
  puts $summary $line
}
close $summary
