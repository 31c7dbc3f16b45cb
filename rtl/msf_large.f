+incdir+rtl
rtl/msf_ram_1r1w.v
rtl/msf_sync.v
rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_secded_enc.v
rtl/msf_secded_dec.v
rtl/msf_timer.v
rtl/msf_fcmd.v
rtl/msf_watchdog.v
rtl/msf_config_tables.v
rtl/msf_config_coef.v
rtl/msf_config_registers.v
rtl/msf_config_epoch.v
rtl/msf_config_read.v
rtl/msf_config.v
rtl/msf_i2c_filter.v
rtl/msf_i2c_target.v
rtl/msf_counters.v
rtl/msf_counter_events.v
rtl/msf_port_queue.v
rtl/msf_drain_track.v
rtl/msf_intake_port.v
rtl/msf_merge.v
rtl/msf_voter_lane.v
rtl/msf_voter.v
rtl/msf_hitbuf.v
rtl/msf_collector_lane.v
rtl/msf_rank_merge.v
rtl/msf_rank_engine.v
rtl/msf_collector.v
rtl/msf_fit_select.v
rtl/msf_fit_road.v
rtl/msf_fit_residual.v
rtl/msf_fit_arith.v
rtl/msf_fitter.v
rtl/msf_crc16.v
rtl/msf_framer.v
rtl/msf_top.v
