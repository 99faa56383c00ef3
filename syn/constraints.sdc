# CLOCK
set clock_period 1667
create_clock -name clk -period $clock_period [get_ports clk_i]

# PORT DELAYS
# Every port is budgeted 30% of the cycle on the far side, which leaves 40%
# for a path that crosses the block without a register. The minimum output
# delay stands for the hold time of the receiving flop.
#
# The minimum input delay stands for a driving flop in a neighbouring block,
# whose clock comes through a tree like this block's own. It must cover the
# insertion delay of the tree, because the port is timed from the ideal
# clock: at 40 ps the memory port block needed hold buffers on 2,085 inputs
# and stopped in clock tree synthesis at the resizer's buffer limit.
set io_inputs [all_inputs -no_clocks]
set_input_delay  -max [expr {0.30 * $clock_period}] -clock clk $io_inputs
set_input_delay  -min 200 -clock clk $io_inputs
set_output_delay -max [expr {0.30 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min -20 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $io_inputs
set_load 4 [all_outputs]

# RESET
# Only the top's reset input is asynchronous. It is released through
# mxl_rst_sync, so that one port is not timed. A unit or hard block gets the
# synchronized reset on its rst_ni, which is timed like any other input, for
# recovery and removal at the flops that it resets.
if { ![info exists ::env(DESIGN_NAME)] } {
  error "DESIGN_NAME is not set, so the reset input cannot be constrained"
}
if { $::env(DESIGN_NAME) eq "mxl_top" } {
  set_false_path -from [get_ports rst_ni]
}
