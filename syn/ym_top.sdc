# Yuma-LDPC timing constraints

# Units are those of the ASAP7 cell libraries (ps, fF)
set clock_period 3000.0
set input_delay_max 600.0
set input_delay_min 20.0
set output_delay_max 600.0
set output_delay_min -20.0

# Create the system clock and its image at the neighbouring blocks
create_clock -name i_clk -period $clock_period [get_ports i_clk]

# Time the ports against a virtual copy of the clock, which layout aligns
# with the clock tree, because the neighbours sit on the same balanced tree.
# Against the ideal port clock every input would need hold padding as long
# as the tree.
create_clock -name io_clk -period $clock_period
set_clock_uncertainty -setup 60.0 [get_clocks {i_clk io_clk}]
set_clock_uncertainty -hold 10.0 [get_clocks {i_clk io_clk}]

# Drive and load the ports as a neighbouring block of the SoC would
set data_inputs [all_inputs -no_clocks]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Constrain every port on both edges of its window
set_input_delay -max $input_delay_max -clock io_clk $data_inputs
set_input_delay -min $input_delay_min -clock io_clk $data_inputs
set_output_delay -max $output_delay_max -clock io_clk [all_outputs]
set_output_delay -min $output_delay_min -clock io_clk [all_outputs]
