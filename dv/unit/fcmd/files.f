rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_timer.v
rtl/msf_fcmd.v
rtl/msf_watchdog.v
dv/tb/msf_ecc_pkg.sv
dv/checkers/msf_timer_checker.sv
dv/checkers/msf_fcmd_checker.sv
dv/checkers/msf_watchdog_checker.sv
dv/unit/fcmd/tb_fcmd.sv
dv/checkers/msf_cover_checker.sv
