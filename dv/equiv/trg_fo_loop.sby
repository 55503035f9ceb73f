# GOLD and GATE are the unmutated and the mutated tree
[options]
mode prove
depth 4

[engines]
smtbmc yices

[file gold.f]
--library=gold
GOLD/rtl/trg_fo_loop.sv

[file gate.f]
--library=gate
GATE/rtl/trg_fo_loop.sv

[script]
# slang keeps one package namespace for every library, so the package is read once
read_slang -C gold.f -C gate.f GOLD/rtl/trg_pkg.sv GOLD/dv/equiv/trg_fo_loop_env.sv GOLD/dv/equiv/trg_fo_loop_miter.sv --top trg_fo_loop_proof -G LANES=16
prep -top trg_fo_loop_miter
