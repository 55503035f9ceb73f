# GOLD and GATE are the unmutated and the mutated tree
[gold]
read_slang GOLD/rtl/trg_pkg.sv GOLD/rtl/trg_fo_loop.sv GOLD/dv/equiv/trg_fo_loop_env.sv --top trg_fo_loop_env -G LANES=16
prep -top trg_fo_loop_env

[gate]
read_slang GATE/rtl/trg_pkg.sv GATE/rtl/trg_fo_loop.sv GOLD/dv/equiv/trg_fo_loop_env.sv --top trg_fo_loop_env -G LANES=16
prep -top trg_fo_loop_env

# the sequence bookkeeping and the harness counters stay inside one partition
[match *]
gold-nomatch records
gate-nomatch records
gold-nomatch started
gate-nomatch started
gold-nomatch reset_n
gate-nomatch reset_n
gold-nomatch lag_ok
gate-nomatch lag_ok
gold-nomatch u_loop.rst_n
gate-nomatch u_loop.rst_n
gold-nomatch u_loop.slope_seq
gate-nomatch u_loop.slope_seq
gold-nomatch u_loop.slope_slot
gate-nomatch u_loop.slope_slot
gold-nomatch u_loop.expected_seq
gate-nomatch u_loop.expected_seq
gold-nomatch u_loop.reinit_*
gate-nomatch u_loop.reinit_*

[strategy pdr]
use sby
depth 4
engine abc pdr
