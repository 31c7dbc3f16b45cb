# Voted register corrects a single upset within one cycle

[tasks]
width1
width8
width13

[options]
mode prove
depth 2

[engines]
smtbmc boolector

[script]
width1: read_slang -G WIDTH=1 --top formal_tmr formal_tmr.sv msf_tmr_reg.v msf_tmr_copy.v
width8: read_slang -G WIDTH=8 -G RESET_VALUE=8'h5a --top formal_tmr formal_tmr.sv msf_tmr_reg.v msf_tmr_copy.v
width13: read_slang -G WIDTH=13 -G RESET_VALUE=13'h1c01 --top formal_tmr formal_tmr.sv msf_tmr_reg.v msf_tmr_copy.v
prep -top formal_tmr

[files]
formal_tmr.sv
../../rtl/msf_tmr_reg.v
../../rtl/msf_tmr_copy.v
