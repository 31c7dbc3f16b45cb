rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_ram_1r1w.v
rtl/msf_secded_enc.v
rtl/msf_secded_dec.v
dv/tb/msf_ecc_pkg.sv
rtl/msf_voter_lane.v
rtl/msf_voter.v
dv/checkers/msf_voter_checker.sv
dv/checkers/msf_voter_cell_checker.sv
dv/checkers/msf_voter_lane_checker.sv
dv/unit/voter/tb_voter.sv
dv/checkers/msf_cover_checker.sv
