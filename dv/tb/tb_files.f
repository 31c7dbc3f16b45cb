dv/tb/msf_tb_pkg.sv
dv/checkers/msf_top_checker.sv
dv/tb/msf_frontend.sv
dv/tb/msf_receiver.sv
dv/tb/tb_top.sv
