# GOLD and GATE are the unmutated and the mutated tree
[tasks]
lanes4
lanes8
lanes16
lanes32
lanes64
lanes128
lanes256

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

[file lanes.f]
lanes4: -G LANES=4
lanes8: -G LANES=8
lanes16: -G LANES=16
lanes32: -G LANES=32
lanes64: -G LANES=64
lanes128: -G LANES=128
lanes256: -G LANES=256

[script]
# slang keeps one package namespace for every library, so the package is read once
read_slang -C gold.f -C gate.f -f lanes.f GOLD/rtl/trg_pkg.sv GOLD/dv/equiv/trg_fo_loop_env.sv GOLD/dv/equiv/trg_fo_loop_miter.sv --top trg_fo_loop_proof
prep -top trg_fo_loop_miter
