`verilator_config
// the package serves every unit and every lane count, so a unit build leaves some of it unused
lint_off -rule UNUSEDPARAM -file "*rtl/trg_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*rtl/trg_tables_pkg.sv"
// the power record carries the whole word configuration and the lock machine reads only its lock fields
lint_off -rule UNUSEDSIGNAL -file "*rtl/trg_stat_if.sv" -match "*pow_cfg*"
// a window needs its group index only within a 64-symbol block, so it reads the two low bits
lint_off -rule UNUSEDSIGNAL -file "*rtl/trg_bps_window.sv" -match "*'index'*"
