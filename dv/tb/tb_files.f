+incdir+dv/tb
dv/tb/msf_tb_pkg.sv
dv/tb/msf_ecc_pkg.sv
dv/tb/msf_upset.sv
dv/checkers/msf_timer_checker.sv
dv/checkers/msf_fcmd_checker.sv
dv/checkers/msf_watchdog_checker.sv
dv/checkers/msf_config_tables_checker.sv
dv/checkers/msf_config_coef_checker.sv
dv/checkers/msf_config_checker.sv
dv/checkers/msf_config_epoch_checker.sv
dv/checkers/msf_i2c_target_checker.sv
dv/checkers/msf_port_queue_checker.sv
dv/checkers/msf_intake_port_checker.sv
dv/checkers/msf_merge_checker.sv
dv/checkers/msf_voter_checker.sv
dv/checkers/msf_voter_lane_checker.sv
dv/checkers/msf_voter_cell_checker.sv
dv/checkers/msf_hitbuf_checker.sv
dv/checkers/msf_collector_lane_checker.sv
dv/checkers/msf_collector_checker.sv
dv/checkers/msf_fitter_checker.sv
dv/checkers/msf_framer_checker.sv
dv/checkers/msf_top_checker.sv
dv/checkers/msf_tmr_checker.sv
dv/checkers/msf_epoch_checker.sv
dv/checkers/msf_cover_checker.sv
dv/tb/msf_frontend.sv
dv/tb/msf_receiver.sv
dv/tb/msf_fcmd_source.sv
dv/tb/msf_i2c_controller.sv
dv/tb/tb_top.sv
