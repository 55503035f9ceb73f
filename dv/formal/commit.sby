[options]
mode prove
depth 3
timeout 600

[engines]
smtbmc yices

[script]
read_slang -f rtl/trg_top.f trg_commit_formal.sv --top trg_commit_formal
hierarchy -top trg_commit_formal
proc
opt_clean
prep -top trg_commit_formal

[files]
rtl ../../rtl
trg_commit_formal.sv
trg_formal_top.svh
