rtl/msf_ram_1r1w.v
rtl/msf_voter_lane.v
rtl/msf_voter.v
dv/checkers/msf_voter_checker.sv
dv/unit/voter/tb_voter.sv
