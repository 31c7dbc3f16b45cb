# Elaboration check of one build

set file_list [lindex $argv 0]

# Read the whole design
yosys read_slang -f $file_list --top msf_top
yosys hierarchy -check -top msf_top
yosys proc
yosys flatten
yosys opt_clean

# Reject latches, loops, undriven and multiply driven nets
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
yosys check -assert
puts "elab: $file_list clean"
