# yurt-met timing constraints

# Core clock, 384 MHz
set clk_period 2604
create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Port budgets: the neighbouring blocks register their side, so each port
# gets 30% of the period at most. An input may change 5% of the period after
# the edge at the earliest, so every output holds its value that long, which
# is a negative minimum output delay. Chained instances then meet hold across
# the boundary from the two budgets alone.
set in_ports [delete_from_list [all_inputs] [get_ports {clk rst_ni}]]
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $in_ports
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $in_ports
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {-0.05 * $clk_period}] [all_outputs]

# The reset is asserted asynchronously and released through the synchronizer,
# so only its release into the first synchronizer flop is timed.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports rst_ni]
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] [get_ports rst_ni]

set_load 2 [all_outputs]
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $in_ports
