# Equivalence of planted fault M22 in the fitter's multiplier, large build

[gold]
read_verilog -sv -I rtl rtl/msf_fit_arith.v
chparam -set OP_W 24 -set SUM_W 65 -set ROUND_BIT 21 msf_fit_arith
prep -top msf_fit_arith

[gate]
read_verilog -sv -I rtl build/mutants/M22/msf_fit_arith.v
chparam -set OP_W 24 -set SUM_W 65 -set ROUND_BIT 21 msf_fit_arith
prep -top msf_fit_arith

[strategy sat]
use sat
depth 5
