rtl/msf_ram_1r1w.v
rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_rank_merge.v
rtl/msf_rank_engine.v
rtl/msf_collector_lane.v
rtl/msf_collector.v
dv/checkers/msf_collector_lane_checker.sv
dv/checkers/msf_collector_checker.sv
dv/unit/collector/tb_collector.sv
