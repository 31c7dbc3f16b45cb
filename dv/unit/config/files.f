rtl/msf_ram_1r1w.v
rtl/msf_config.v
dv/checkers/msf_config_checker.sv
dv/unit/config/tb_config.sv
