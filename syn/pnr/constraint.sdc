# Churu-XBAR unit constraints

set clock_period 2083

# Clock
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 40 [get_clocks clk]
set_clock_uncertainty -hold 10 [get_clocks clk]

# Neighbouring units and the reset synchronizer sit on the same clock tree as
# this unit, so port delays are taken from one leaf of its own tree. Against the
# ideal clock every input into a flop would fail hold by the insertion delay.
set reference_clock_pin [lindex [sta::sort_by_full_name [all_registers -clock_pins]] 0]

# Inputs
# The minimum input delay is the earliest change that the output budget below
# lets a neighbouring unit make, 10 ps of hold uncertainty past a -10 ps minimum
# output delay, so the hold budgets of two units meet.
set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]
set_input_delay -max 520 -clock clk -reference_pin $reference_clock_pin $data_inputs
set_input_delay -min 20 -clock clk -reference_pin $reference_clock_pin $data_inputs
set_input_transition 20 [all_inputs -no_clocks]

# Reset release is a flop output of chx_reset_sync, so its recovery and
# removal are timed like data.
set_input_delay -max 300 -clock clk -reference_pin $reference_clock_pin [get_ports rst_n]
set_input_delay -min 20 -clock clk -reference_pin $reference_clock_pin [get_ports rst_n]

# Outputs
set_output_delay -max 520 -clock clk -reference_pin $reference_clock_pin [all_outputs]
set_output_delay -min -10 -clock clk -reference_pin $reference_clock_pin [all_outputs]
set_load 2 [all_outputs]
