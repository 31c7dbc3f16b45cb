rtl/msf_sync.v
rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_i2c_filter.v
rtl/msf_i2c_target.v
dv/checkers/msf_i2c_target_checker.sv
dv/unit/i2c/tb_i2c.sv
