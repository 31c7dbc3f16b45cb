# Equivalence of planted fault M23 in the merge, large build

[gold]
read_verilog -sv -I rtl rtl/msf_merge.v
prep -top msf_merge
flatten

[gate]
read_verilog -sv -I rtl build/mutants/M23/msf_merge.v
prep -top msf_merge
flatten

[match *]
gold-nomatch parity_port
gate-nomatch parity_port
gold-nomatch parity_found
gate-nomatch parity_found

[strategy sat]
use sat
depth 5
