+incdir+dv/tb
dv/tb/msf_tb_pkg.sv
dv/tb/msf_ecc_pkg.sv
dv/tb/msf_frontend.sv
dv/tb/msf_receiver.sv
dv/tb/msf_fcmd_source.sv
dv/tb/msf_i2c_controller.sv
dv/tb/tb_gl.sv
