`verilator_config
// testbench and C model glue are not part of the design
coverage_off -file "*dv/tb/*"
// bound assertion checkers are verification code and never synthesized
coverage_off -file "*rtl/*_sva.sv"
