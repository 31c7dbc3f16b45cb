# No segment or frame mixes two configuration epochs

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top formal_epoch formal_epoch.sv msf_timer.v msf_fcmd.v msf_config.v msf_config_epoch.v msf_config_registers.v msf_config_read.v msf_config_tables.v msf_config_coef.v msf_framer.v msf_crc16.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
prep -top formal_epoch
memory_map
opt -fast

[files]
formal_epoch.sv
../../rtl/msf_timer.v
../../rtl/msf_fcmd.v
../../rtl/msf_config.v
../../rtl/msf_config_epoch.v
../../rtl/msf_config_registers.v
../../rtl/msf_config_read.v
../../rtl/msf_config_tables.v
../../rtl/msf_config_coef.v
../../rtl/msf_framer.v
../../rtl/msf_crc16.v
../../rtl/msf_ram_1r1w.v
../../rtl/msf_secded_enc.v
../../rtl/msf_secded_dec.v
../../rtl/msf_tmr_reg.v
../../rtl/msf_tmr_copy.v
../../rtl/msf_count_ones.v
../../rtl/msf_defs.vh
../../rtl/msf_secded.vh
