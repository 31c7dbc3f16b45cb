# Unit hierarchy for synthesis

# Keep every unit of msf_top as its own module, and every copy of a voted
# register, which would otherwise be merged with its two siblings. The
# table store, coefficient store, SECDED codecs, lanes and port queues are
# kept too, so that ABC maps each module once and never sees the whole
# configuration unit as one netlist.
foreach unit {
  msf_timer msf_fcmd msf_watchdog msf_config msf_config_tables
  msf_config_coef msf_i2c_target msf_intake_port msf_port_queue msf_merge
  msf_voter msf_voter_lane msf_hitbuf msf_collector msf_collector_lane
  msf_fitter msf_framer msf_counters msf_counter_events msf_secded_enc
  msf_secded_dec msf_tmr_copy
} {
  setattr -mod -set keep_hierarchy 1 "${unit}" "${unit}\$*"
}
