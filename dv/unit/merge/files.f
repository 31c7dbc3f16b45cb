rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_merge.v
dv/checkers/msf_merge_checker.sv
dv/unit/merge/tb_merge.sv
