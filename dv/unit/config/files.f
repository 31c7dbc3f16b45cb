rtl/msf_ram_1r1w.v
rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_secded_enc.v
rtl/msf_secded_dec.v
rtl/msf_config_tables.v
rtl/msf_config_coef.v
rtl/msf_config_registers.v
rtl/msf_config_epoch.v
rtl/msf_config_read.v
rtl/msf_config.v
dv/tb/msf_ecc_pkg.sv
dv/checkers/msf_config_tables_checker.sv
dv/checkers/msf_config_coef_checker.sv
dv/checkers/msf_config_checker.sv
dv/checkers/msf_config_epoch_checker.sv
dv/unit/config/tb_config.sv
dv/checkers/msf_cover_checker.sv
