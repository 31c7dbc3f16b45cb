# Equivalence of planted fault M44 in the watchdog's lag reset value

[options]
mode prove
# Depth 1 cannot prove the copies of a voted register, which may
# disagree in the first step of the induction
depth 2

[engines]
smtbmc yices

[script]
plugin -i slang
read_slang --top msf_m44_miter -I . msf_watchdog.v mutant/msf_watchdog.v msf_timer.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v M44.sv
hierarchy -top msf_m44_miter
proc
flatten
opt_clean

[files]
rtl/msf_defs.vh
rtl/msf_watchdog.v
rtl/msf_timer.v
rtl/msf_tmr_reg.v
rtl/msf_tmr_copy.v
rtl/msf_count_ones.v
dv/mutants/M44.sv
mutant/msf_watchdog.v build/mutants/M44/msf_watchdog.v
