# 585.9375 MHz at the ASAP7 slow corner (units: ps)
set clk_period 1706.7
set io_max 0.2
set io_min 0.05
create_clock -name clk -period $clk_period [get_ports clk]

# data ports
set resets [get_ports -quiet {rst_n presetn}]
set data_in {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact {rst_n presetn} [get_name $port]] < 0 } {
    lappend data_in $port
  }
}

# In the layout flow the port delays are referenced to the clock pin of an
# output register, so that after clock tree synthesis the outside registers
# see the same insertion delay as the unit's own. An output register is
# taken because it drives a port and so is never removed as dead logic,
# which would leave the reference dangling. With an ideal clock the
# reference adds nothing, so synthesis keeps plain port delays.
set reference {}
if { [info exists ::env(TRG_IO_REFERENCE)] && $::env(TRG_IO_REFERENCE) != "" } {
  set pins [get_pins -quiet {out_bits*/CLK}]
  if { [llength $pins] == 0 } {
    set pins [all_registers -clock_pins]
  }
  set reference [list -reference_pin [lindex $pins 0]]
}
set_input_delay -max [expr {$clk_period * $io_max}] -clock clk {*}$reference $data_in
set_input_delay -min [expr {$clk_period * $io_min}] -clock clk {*}$reference $data_in
set_output_delay -max [expr {$clk_period * $io_max}] -clock clk {*}$reference [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min}] -clock clk {*}$reference [all_outputs]

# Resets are false paths because they are not buffered before placement, so
# only data pins are timed.
set_false_path -from $resets
