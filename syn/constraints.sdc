# Medway-SF timing constraints

# Core clock, 360 MHz, in picoseconds
set clk_period 2778
set clk_port [get_ports clk]
create_clock -name clk -period $clk_period $clk_port

# Port budgets
# The hit ports, fast commands and reset come from logic in the same clock
# on the front-end board. The maximum leaves 1,000 ps for its clock-to-output
# and board wire, and the minimum of 100 ps is its fastest clock-to-output,
# which the hold check must not rely on being larger. The I2C address straps
# are static and pass a synchronizer, and take the same budgets.
set input_max 1000
set input_min 100

# The link word, hit ready and calibration pulse are captured in the same
# clock by the serializer and the front end. The maximum gives them 1,000 ps
# of setup and wire, and the minimum of 0 ps takes their hold time as covered
# by the shortest board wire.
set output_max 1000
set output_min 0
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
# keep the delays above so that every port has both values.
set_false_path -from [get_ports {i2c_scl i2c_sda}]

# The synchronous reset keeps the port budgets above. Its net is buffered
# only at placement, so reports taken before placement leave it out.
