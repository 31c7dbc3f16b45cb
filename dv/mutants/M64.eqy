# Equivalence of planted fault M64 in the CRC tap function, both builds

[gold]
read_verilog -sv -I rtl rtl/msf_crc16.v dv/mutants/M64.sv
prep -top msf_m64_crcs

[gate]
read_verilog -sv -I rtl build/mutants/M64/msf_crc16.v dv/mutants/M64.sv
prep -top msf_m64_crcs

[strategy sat]
use sat
depth 1
