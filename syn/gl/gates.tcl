# Gate netlist for Verilator

set netlist [lindex $argv 0]
set output [lindex $argv 1]
set libraries [lrange $argv 2 end]

# Read every cell as logic from its Liberty function
# The clock-gate cells have no function on their gated output, so they are
# read without it and must not appear in the netlist.
foreach library $libraries {
  yosys read_liberty -ignore_miss_func $library
}
yosys read_verilog $netlist
yosys hierarchy -check -top msf_top
yosys select -assert-none t:ICG*

# Flatten into generic gates and flops
# The units keep their hierarchy from synthesis, which flatten would honour.
yosys setattr -mod -unset keep_hierarchy
yosys flatten -noscopeinfo
yosys opt_clean -purge
yosys select -assert-none c:* t:\$* %d
yosys check -assert
yosys stat

yosys write_verilog -noattr $output
puts "gl: wrote $output"
