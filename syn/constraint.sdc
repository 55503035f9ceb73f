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
set_input_delay -max [expr {$clk_period * $io_max}] -clock clk $data_in
set_input_delay -min [expr {$clk_period * $io_min}] -clock clk $data_in
set_output_delay -max [expr {$clk_period * $io_max}] -clock clk [all_outputs]
set_output_delay -min [expr {$clk_period * $io_min}] -clock clk [all_outputs]

# Resets are false paths because they are not buffered before placement, so
# only data pins are timed.
set_false_path -from $resets
