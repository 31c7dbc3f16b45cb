# Framer sends exactly one frame per crossing at its scheduled cycle

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top formal_framer formal_framer.sv msf_timer.v msf_framer.v msf_crc16.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
prep -top formal_framer
memory_map
opt -fast
setundef -anyseq

[files]
formal_framer.sv
../../rtl/msf_timer.v
../../rtl/msf_framer.v
../../rtl/msf_crc16.v
../../rtl/msf_tmr_reg.v
../../rtl/msf_tmr_copy.v
../../rtl/msf_count_ones.v
../../rtl/msf_defs.vh
