# Timing constraints for ivory_temp3w: one 50 MHz clock, delays on every port.
current_design ivory_temp3w

set clk_period 20.0
create_clock -name clk_i -period $clk_period [get_ports clk_i]

# Uncertainty: the clock tree of this block is propagated after CTS, so skew inside it is
# timed; the margin covers what is not: the clock source's jitter and the skew to the
# neighbouring logic's tree (setup, 0.25 ns), and on-chip variation between launch and
# capture branches, which the corners alone do not model (hold, 0.15 ns).
set_clock_uncertainty -setup 0.25 [get_clocks clk_i]
set_clock_uncertainty -hold 0.15 [get_clocks clk_i]

# The block sits on the same die as the logic on both sides of its ports. Setup: each side
# is given 20 % of the period (4 ns), which leaves the block 60 % for its own paths into
# and out of registers; every output comes straight from a flop, so 4 ns is ample.
set io_delay_max [expr {$clk_period * 0.2}]
# Hold, inputs: a neighbouring flop's output can change right after the edge, so no delay
# is assumed (0 ns, the driver's minimum clock-to-output taken as unknown).
set input_delay_min 0.0
# Hold, outputs: the receiving flop is a kit flip-flop, whose data hold requirement is at
# most 0.31 ns (slow corner); an output must not change until that long after the edge.
set output_delay_min -0.31

# rst_ni, t3w_dq_i and test_mode_i are asynchronous to clk_i and enter through
# synchronizers (test_mode_i is static in operation); timebase_i is a synchronous count.
# All get the same input delays so that every port is timed and no path goes unconstrained.
set_input_delay -max $io_delay_max -clock clk_i [all_inputs -no_clocks]
set_input_delay -min $input_delay_min -clock clk_i [all_inputs -no_clocks]
set_output_delay -max $io_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# Drive and load: each input is driven by the kit's weakest buffer (sg13g2_buf_1), and each
# output drives four kit gate inputs (about 2.1 fF each) through up to 200 um of signal wire
# (0.173 fF/um in the platform's RC set): 0.04 pF.
set_driving_cell -lib_cell sg13g2_buf_1 -pin X [all_inputs -no_clocks]
set_load 0.04 [all_outputs]
