# Equivalence of planted fault M49 in the scrub's double-error flag

[options]
mode prove
# Depth 1 cannot prove the copies of a voted register, which may
# disagree in the first step of the induction
depth 2

[engines]
smtbmc yices

[script]
# Four coefficient words keep the induction short. The flag's logic does not
# depend on the number of layers.
plugin -i slang
read_slang --top msf_m49_miter -G NUM_LAYERS=1 -I . msf_config_coef.v mutant/msf_config_coef.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v M49.sv
hierarchy -top msf_m49_miter
proc
flatten
memory_map
opt_clean

[files]
rtl/msf_defs.vh
rtl/msf_secded.vh
rtl/msf_config_coef.v
rtl/msf_ram_1r1w.v
rtl/msf_secded_enc.v
rtl/msf_secded_dec.v
rtl/msf_tmr_reg.v
rtl/msf_tmr_copy.v
dv/mutants/M49.sv
mutant/msf_config_coef.v build/mutants/M49/msf_config_coef.v
