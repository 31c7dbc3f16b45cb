# Unit hierarchy for synthesis

# Keep every unit of msf_top as its own module, and every copy of a voted
# register, which would otherwise be merged with its two siblings
foreach unit {
  msf_timer msf_config msf_intake_port msf_merge msf_voter msf_hitbuf
  msf_collector msf_fitter msf_framer msf_counters msf_tmr_copy
} {
  setattr -mod -set keep_hierarchy 1 "${unit}\$*"
}
