# Medway-SF timing constraints

# Core clock, 360 MHz, in picoseconds
set clk_period 2778

# Find the clock port as the input whose net reaches the flop clock pins.
# The same file serves msf_top and each unit laid out alone, whose clock
# port need not have the same name. Only the synthesized netlist, before
# clock buffering, is constrained from this file.
set clock_pins [dict create]
foreach pin [all_registers -clock_pins] {
  dict set clock_pins [get_full_name $pin] 1
}
set clk_port {}
foreach port [all_inputs] {
  foreach pin [get_fanout -from $port -flat -pin_levels 1] {
    if { [dict exists $clock_pins [get_full_name $pin]] } {
      lappend clk_port $port
      break
    }
  }
}
if { [llength $clk_port] != 1 } {
  error "constraints: expected one clock port, found [llength $clk_port]"
}
create_clock -name clk -period $clk_period $clk_port

# Clock uncertainty
# The core clock comes from a PLL that multiplies the 40 MHz bunch clock by
# nine. Setup takes 30 ps of peak period jitter of that PLL plus a 20 ps
# sign-off margin. Hold compares launch and capture on the same edge, so
# jitter cancels and only the margin remains.
set clk_jitter 30
set clk_margin 20
set_clock_uncertainty -setup [expr { $clk_jitter + $clk_margin }] [get_clocks clk]
set_clock_uncertainty -hold $clk_margin [get_clocks clk]

# Give the ideal clock the slew of a buffered clock net until the clock tree
# is built and the clock is propagated
set_clock_transition 20 [get_clocks clk]

# Port budgets
# Every port of msf_top and of each unit meets logic in the same clock,
# either the front-end board, the serializer or a neighboring unit. An
# input may arrive up to 40% of the period after the edge, which leaves the
# driving side its flop, logic and wire, and an output must be ready 40% of
# the period before the next edge for the logic and setup of the capturing
# side. A path through a unit from input to output gets the remaining 20%.
set input_max [expr { round(0.40 * $clk_period) }]
set output_max [expr { round(0.40 * $clk_period) }]

# Hold is split the same way on both sides of a port. An input is held for
# at least 2% of the period after the edge, and an output must change no
# earlier than that, so that two units meeting at a port never rely on each
# other for more.
set input_min [expr { round(0.02 * $clk_period) }]
set output_min [expr { -round(0.02 * $clk_period) }]
set non_clock_inputs [all_inputs -no_clocks]

# Drive inputs from a buffer and load outputs with four buffer inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $non_clock_inputs
set_load 3.898 [all_outputs]

# Synchronous inputs and outputs
set_input_delay -clock clk -max $input_max $non_clock_inputs
set_input_delay -clock clk -min $input_min $non_clock_inputs
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]

# The I2C clock and data pins are asynchronous to clk and only enter the
# design through the msf_sync wrapper, so their paths are not timed. They
# keep the delays above so that every port has both values. Only msf_top
# and msf_i2c_target have these pins.
set i2c_pins [get_ports -quiet {i2c_scl i2c_sda}]
if { [llength $i2c_pins] > 0 } {
  set_false_path -from $i2c_pins
}

# The synchronous reset keeps the port budgets above. Its net is buffered
# only at placement, so reports taken before placement leave it out.
