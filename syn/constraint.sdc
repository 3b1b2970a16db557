# =============================================================================
# constraint.sdc : 64 MHz clock and port budgets for synthesis and layout
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period 15.625
set clk_name   clk
set clk_port   [get_ports i_clk]

create_clock -name $clk_name -period $clk_period $clk_port
# Setup margin covers jitter and the skew still unknown before the clock
# tree. Sign-off takes hold slack against 0 ns with only this 0.05 ns.
# HOLD_SLACK_MARGIN (0.2 ns) is the hold repair's target, not a check.
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.05 [get_clocks $clk_name]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Inputs arrive up to 30 % of the period after the edge and may change right
# after it, and outputs must be valid 30 % of the period before the next edge.
# The block keeps 70 % at each port and 40 % on a path from port to port. The
# 0 ns minimum is the earliest a neighbouring flop on the same clock can
# change, so every port is also a hold check.
set io_max [expr {0.30 * $clk_period}]
set io_min 0.0

set data_inputs [all_inputs -no_clocks]
set data_outputs [all_outputs]

set_input_delay  -max $io_max -clock $clk_name $data_inputs
set_input_delay  -min $io_min -clock $clk_name $data_inputs
set_output_delay -max $io_max -clock $clk_name $data_outputs
set_output_delay -min $io_min -clock $clk_name $data_outputs

# -----------------------------------------------------------------------------
# Port electrical
# -----------------------------------------------------------------------------

set_driving_cell -lib_cell sg13g2_buf_4 -pin X $data_inputs
set_load 0.01 $data_outputs
