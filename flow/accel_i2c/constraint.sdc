# Timing constraints for ivory_accel_i2c_seq: one 50 MHz clock, delays on every port.
current_design ivory_accel_i2c_seq

set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# The block sits on the same die as the logic on both sides of its ports: each side is
# given 20 % of the period (4 ns), which leaves the block 60 % for its own paths into
# and out of registers. Every output comes straight from a flop, so 4 ns is ample.
set io_delay [expr {$clk_period * 0.2}]

# rst_ni, int_i, i2c_scl_i, i2c_sda_i and test_mode_i are asynchronous to clk_i and enter
# through synchronizers (test_mode_i is static in operation); they get the same input delay
# as the rest so that every port is timed and no path goes unconstrained.
set_input_delay $io_delay -clock clk_i [all_inputs -no_clocks]
set_output_delay $io_delay -clock clk_i [all_outputs]

# No false path and no multicycle path: every path, reset recovery and removal included,
# is timed at one clock period at the slow and the fast corner (CORNERS in config.mk).
