rtl/msf_merge.v
dv/checkers/msf_merge_checker.sv
dv/unit/merge/tb_merge.sv
