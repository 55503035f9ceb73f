`verilator_config

// 16-lane group modules, each verilated and compiled once per parameter set
hier_block -module "trg_bps_group"
hier_block -module "trg_bps_window"
hier_block -module "trg_bps_pick"
hier_block -module "trg_comp_group"
hier_block -module "trg_interp_group"
