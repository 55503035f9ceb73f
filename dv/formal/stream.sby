[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -f rtl/trg_top.f trg_stream_formal.sv --top trg_stream_formal
hierarchy -top trg_stream_formal
proc
opt_clean
cutpoint c:*dut.u_pilot_est.* c:*dut.u_fo_track.* c:*dut.u_csr.* c:*dut.u_ingress.u_lfsr*
opt_clean
prep -top trg_stream_formal

[files]
rtl ../../rtl
trg_stream_formal.sv
trg_formal_top.svh
