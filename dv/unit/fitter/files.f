rtl/msf_tmr_copy.v
rtl/msf_tmr_reg.v
rtl/msf_count_ones.v
rtl/msf_secded_enc.v
rtl/msf_secded_dec.v
dv/tb/msf_ecc_pkg.sv
rtl/msf_fit_arith.v
rtl/msf_fit_select.v
rtl/msf_fit_road.v
rtl/msf_fit_residual.v
rtl/msf_fitter.v
rtl/msf_hitbuf.v
dv/checkers/msf_fitter_checker.sv
dv/checkers/msf_hitbuf_checker.sv
dv/unit/fitter/tb_fitter.sv
