# Equivalence of planted fault M40 in the I2C target's timeout, shipped parameters

[options]
mode prove
# Depth 1 cannot prove the copies of a voted register, which may
# disagree in the first step of the induction
depth 2

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang --top msf_m40_miter -I . msf_i2c_target.v mutant/msf_i2c_target.v msf_i2c_filter.v msf_sync.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v M40.sv
hierarchy -top msf_m40_miter
proc
flatten
opt_clean

[files]
rtl/msf_defs.vh
rtl/msf_i2c_target.v
rtl/msf_i2c_filter.v
rtl/msf_sync.v
rtl/msf_tmr_reg.v
rtl/msf_tmr_copy.v
rtl/msf_count_ones.v
dv/mutants/M40.sv
mutant/msf_i2c_target.v build/mutants/M40/msf_i2c_target.v
