# CLOCK
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
# Every port is budgeted 30% of the cycle on the far side, which leaves 40%
# for a path that crosses the block without a register. The minimum input
# delay stands for the fastest driving flop at the fast corner, and the
# minimum output delay for the hold time of the receiving flop.
set io_inputs [all_inputs -no_clocks]
set_input_delay  -max [expr {0.30 * $clock_period}] -clock clk $io_inputs
set_input_delay  -min 40 -clock clk $io_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $io_inputs
set_load 4 [all_outputs]

# RESET
# The reset input is asserted asynchronously and released through the reset
# synchronizer, so its port is not timed. The synchronized reset inside the
# block is timed as a recovery path once it has been buffered.
set_false_path -from [get_ports rst_ni]
