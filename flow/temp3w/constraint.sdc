# Timing constraints for ivory_temp3w: one 50 MHz clock, delays on every port.
current_design ivory_temp3w

set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The block sits on the same die as the logic on both sides of its ports: each side is
# given 20 % of the period (4 ns), which leaves the block 60 % for its own paths into
# and out of registers. Every output comes straight from a flop, so 4 ns is ample.
set io_delay [expr {$clk_period * 0.2}]

# rst_ni, t3w_dq_i and test_mode_i are asynchronous to clk_i and enter through
# synchronizers (test_mode_i is static in operation); timebase_i is a synchronous count.
# All get the same input delay so that every port is timed and no path goes unconstrained.
set_input_delay $io_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk_i [all_outputs]
