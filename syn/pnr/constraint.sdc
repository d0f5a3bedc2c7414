# Unit timing at 400 MHz

set clock_period 2500
set input_max 500
set input_min 100
set output_max 500
set output_min 0

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 50 [get_clocks clk]

# Hold uncertainty leaves out the cycle-to-cycle jitter, which a check
# between flops on the same edge does not see.
set_clock_uncertainty -hold 20 [get_clocks clk]

# Ports between units
# The minimum input delay stands for the driving unit's own clock
# insertion delay (about 95 ps at BC for a unit of zm_ctl's size), so an
# input is not padded against an ideal launch edge that no flop has.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $input_max -clock clk $data_inputs
set_input_delay -min $input_min -clock clk $data_inputs

# Launch the inputs from a register of the unit where its tree is balanced
# to macros (ZM_INPUT_LAUNCH = register). Inside zm_top the driving unit
# sits on the same balanced tree, so its launch edge arrives with about the
# same insertion delay as the capture register, not at a fixed 100 ps.
if {[info exists ::env(ZM_INPUT_LAUNCH)] && $::env(ZM_INPUT_LAUNCH) eq "register"} {
  set launch_pin [lindex [all_registers -edge_triggered -clock_pins] 0]
  set_input_delay -max $input_max -clock clk -reference_pin $launch_pin $data_inputs
  set_input_delay -min 0 -clock clk -reference_pin $launch_pin $data_inputs
}
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2 [all_outputs]

# Inside the top level, rst_n of a unit is the output of the reset
# synchronizer, so its release is timed like any data input and its
# recovery and removal checks stay on. Its assertion is asynchronous and
# is not timed.
