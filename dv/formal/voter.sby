# Every Hough cell read equals the accepted votes of its own crossing

[tasks]
lane0
lane1
lane2
lane3
cover

[options]
lane0: mode prove
lane0: depth 5
lane1: mode prove
lane1: depth 5
lane2: mode prove
lane2: depth 5
lane3: mode prove
lane3: depth 5
cover: mode cover
cover: depth 75

[engines]
smtbmc yices

[script]
lane0: read_slang -G CHECK_LANE=0 --top formal_voter formal_voter.sv msf_voter.v msf_voter_lane.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
lane1: read_slang -G CHECK_LANE=1 --top formal_voter formal_voter.sv msf_voter.v msf_voter_lane.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
lane2: read_slang -G CHECK_LANE=2 --top formal_voter formal_voter.sv msf_voter.v msf_voter_lane.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
lane3: read_slang -G CHECK_LANE=3 --top formal_voter formal_voter.sv msf_voter.v msf_voter_lane.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
cover: read_slang -G CHECK_LANE=0 --top formal_voter formal_voter.sv msf_voter.v msf_voter_lane.v msf_ram_1r1w.v msf_secded_enc.v msf_secded_dec.v msf_tmr_reg.v msf_tmr_copy.v msf_count_ones.v
prep -top formal_voter
memory_map
opt -fast
techmap
opt -fast
setundef -anyseq

[files]
formal_voter.sv
../../rtl/msf_voter.v
../../rtl/msf_voter_lane.v
../../rtl/msf_ram_1r1w.v
../../rtl/msf_secded_enc.v
../../rtl/msf_secded_dec.v
../../rtl/msf_tmr_reg.v
../../rtl/msf_tmr_copy.v
../../rtl/msf_count_ones.v
../../rtl/msf_defs.vh
../../rtl/msf_secded.vh
