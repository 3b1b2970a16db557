# =============================================================================
# constraint.sdc : 64 MHz clock and port budgets for bk_dtof_sensor
# =============================================================================

# -----------------------------------------------------------------------------
# Clock
# -----------------------------------------------------------------------------

set clk_period 15.625
set clk_name   clk
set clk_port   [get_ports i_clk]

create_clock -name $clk_name -period $clk_period $clk_port
# Setup margin covers jitter and the skew still unknown before the clock
# tree. Sign-off checks hold against zero with this 0.05 ns alone, and the
# 0.2 ns of HOLD_SLACK_MARGIN is only what the hold repair aims at.
set_clock_uncertainty -setup 0.25 [get_clocks $clk_name]
set_clock_uncertainty -hold 0.05 [get_clocks $clk_name]

# -----------------------------------------------------------------------------
# Port budgets
# -----------------------------------------------------------------------------

# Every input but i_clk arrives at most 30 % of the period (4.688 ns) after the
# edge and holds 0 ns, and every output is required 30 % of the period before
# the next edge, 0 ns minimum. A path from port to port has 40 % of the period
# inside the block. The minimum of 0 ns is the earliest a neighbouring flop on
# the same clock can change, which makes every port a hold check.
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
