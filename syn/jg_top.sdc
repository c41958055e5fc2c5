# ASAP7 libraries time in picoseconds
set clock_period 2500
set io_max 750
set io_min 50

create_clock -name clk -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 50 [get_clocks clk]
# hold gets its own, smaller margin: with 50 ps nearly every register-to-register
# path at the fast corner needed a hold buffer, a third of each unit's cells
set_clock_uncertainty -hold 20 [get_clocks clk]

set data_inputs [delete_from_list [all_inputs] [get_ports {clk_i rst_ni}]]
set_input_delay -max $io_max -clock clk $data_inputs
set_input_delay -min $io_min -clock clk $data_inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# The reset tree is built in layout, so the reset pin is not timed before placement.
# The layout takes the false path back once the clock tree is in, and sign-off checks
# recovery and removal against these delays.
set_input_delay -max $io_max -clock clk [get_ports rst_ni]
set_input_delay -min $io_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
