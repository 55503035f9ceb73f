[tasks]
raw
bps
flag
slip
interp

[options]
mode prove
depth 3
timeout 300

[engines]
smtbmc yices

[script]
raw: read_slang trg_delay.sv trg_valid_delay.sv trg_delay_formal.sv --top trg_delay_formal -G DEPTH=9
bps: read_slang trg_delay.sv trg_valid_delay.sv trg_delay_formal.sv --top trg_delay_formal -G DEPTH=22
flag: read_slang trg_delay.sv trg_valid_delay.sv trg_delay_formal.sv --top trg_delay_formal -G DEPTH=68
slip: read_slang trg_delay.sv trg_valid_delay.sv trg_delay_formal.sv --top trg_delay_formal -G DEPTH=69
interp: read_slang trg_delay.sv trg_valid_delay.sv trg_delay_formal.sv --top trg_delay_formal -G DEPTH=69
prep -top trg_delay_formal

[files]
../../rtl/trg_delay.sv
../../rtl/trg_valid_delay.sv
trg_delay_formal.sv
