set clk_period 10.417
set clk_port i_clk

# CLOCK
create_clock -name core_clk -period $clk_period [get_ports $clk_port]

# Jitter and the skew left after the clock tree is built. Synthesis adds no
# margin of its own, so this is the only one.
set_clock_uncertainty -setup 0.25 [get_clocks core_clk]
set_clock_uncertainty -hold 0.10 [get_clocks core_clk]

# PORT BUDGETS
# The bridge logic on the far side of each port is given 30% of the period
# and the block keeps the rest. The minimum of 0 stands for a neighbouring
# register on the same clock tree with no logic in between, which is the
# hold case that layout must cover.
set io_max [expr {0.30 * $clk_period}]
set io_min 0.0

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $io_max -clock core_clk $data_inputs
set_input_delay -min $io_min -clock core_clk $data_inputs
set_output_delay -max $io_max -clock core_clk [all_outputs]
set_output_delay -min $io_min -clock core_clk [all_outputs]

# PORT ELECTRICAL
set_input_transition 0.15 $data_inputs
set_load 0.01 [all_outputs]
