# OpenROAD flow configuration for Trogon-CPE on ASAP7.
# TRG_TOP names the top module, TRG_LANES its lane count (empty for a top
# without LANES), TRG_ROOT the repository.
export PLATFORM           = asap7
export DESIGN_NAME        = $(TRG_TOP)
export DESIGN_NICKNAME    = $(TRG_TOP)$(if $(TRG_LANES),_l$(TRG_LANES))
export VERILOG_FILES      = $(addprefix $(TRG_ROOT)/,$(shell cat $(TRG_ROOT)/rtl/trg_top.f)) \
                            $(wildcard $(TRG_ROOT)/syn/wrap/*.sv)
export VERILOG_TOP_PARAMS = $(if $(TRG_LANES),LANES $(TRG_LANES))
export SDC_FILE           = $(TRG_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export SYNTH_HIERARCHICAL ?= 1
# slang copies a module for every instance unless instance caching is on, so
# without it each of the 16 groups of a full-size unit is mapped on its own
export SYNTH_SLANG_ARGS   = --disable-instance-caching=false
export ADDER_MAP_FILE     =

# the sine tables are read-only and map to logic; no RAM is inferred
export SYNTH_MEMORY_MAX_BITS = 5120

# setup at the slow corner, hold at both
export CORNER             = WC
export CORNERS            = WC BC
export WC_LIB_FILES       = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES       = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

export CORE_UTILIZATION   ?= 45
export PLACE_DENSITY      ?= 0.55
export SKIP_INCREMENTAL_REPAIR = 1
export SKIP_LAST_GASP     = 1
