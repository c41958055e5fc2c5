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
set_output_delay -max $io_max -clock clk [all_outputs]

# The neighbours of a unit hang off the same clock tree, so they launch its inputs and capture
# its outputs at about the insertion delay of its own registers. The minimum delays are therefore
# counted from the clock at one of its flip-flops. Counted from the ideal edge, about half of the
# hold buffers of the DRAM master sat on input paths, each worth the whole insertion delay.
# Before the clock tree is built the reference is the ideal edge.
set clock_ref ""
catch {
  foreach pin [all_registers -edge_triggered -clock_pins] {
    if {![get_property [get_lib_cells -of_objects [get_cells -of_objects $pin]] is_memory]} {
      set clock_ref $pin
      break
    }
  }
}
if {$clock_ref ne ""} {
  set_input_delay -min $io_min -clock clk -reference_pin $clock_ref $data_inputs
  set_output_delay -min $io_min -clock clk -reference_pin $clock_ref [all_outputs]
} else {
  set_input_delay -min $io_min -clock clk $data_inputs
  set_output_delay -min $io_min -clock clk [all_outputs]
}

# The reset tree is built in layout, so the reset pin is not timed before placement.
# The layout takes the false path back once the clock tree is in, and sign-off checks
# recovery and removal against these delays.
set_input_delay -max $io_max -clock clk [get_ports rst_ni]
set_input_delay -min $io_min -clock clk [get_ports rst_ni]
set_false_path -from [get_ports rst_ni]
