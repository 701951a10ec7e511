# The ASAP7 Liberty files count time in picoseconds, so 2604 is 384 MHz
set clk_period 2604

# PORT BUDGETS
# The negative output minimum makes every run hold its outputs for the same
# 0.05 of the period that its neighbours' inputs assume, so the hold of a
# path between two runs is checked on the driving side.
set input_max_fraction 0.25
set input_min_fraction 0.05
set output_max_fraction 0.25
set output_min_fraction -0.05

create_clock -name i_clk -period $clk_period [get_ports i_clk]

# The reset is timed as a data input. Only the pre-placement report of
# syn/synth.sh sets it false, because its net is unbuffered before placement.
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock i_clk -max [expr {$input_max_fraction * $clk_period}] $data_inputs
set_input_delay -clock i_clk -min [expr {$input_min_fraction * $clk_period}] $data_inputs
set_output_delay -clock i_clk -max [expr {$output_max_fraction * $clk_period}] [all_outputs]
set_output_delay -clock i_clk -min [expr {$output_min_fraction * $clk_period}] [all_outputs]

# EXCEPTIONS
# None. A failing path is fixed in the RTL, not here.
