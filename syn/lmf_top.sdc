# Luskentyre-MCFE timing constraints

# Times are in ps, the unit of the ASAP7 standard-cell libraries.
set clk_period 2780

# Controller clock
create_clock -name clk -period $clk_period [get_ports clk]

set data_inputs [delete_from_list [all_inputs -no_clocks] [get_ports rst_n]]

# Port budgets
# Every neighbour (AXI interconnect, home node, back end, APB bridge) launches and
# captures in flops next to the block. The late figure of 30% of the period covers
# their clock-to-output or setup time plus the top-level route, which leaves 70% to
# the block. The early figure of 5% is the fastest clock-to-output of such a flop,
# and at the outputs the wire and buffering that layout always places before the
# receiving flop.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] $data_inputs
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] $data_inputs
set_output_delay -clock clk -max [expr {0.30 * $clk_period}] [all_outputs]
set_output_delay -clock clk -min [expr {0.05 * $clk_period}] [all_outputs]

# Asynchronous reset
# rst_n is asserted at any time and reaches only the clear pins of the reset
# synchronizer, whose chain retimes the release, so no path from it is timed.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] [get_ports rst_n]
set_false_path -from [get_ports rst_n]

# The synchronized reset drives thousands of clear pins on one net that is only
# buffered in layout, so before placement its recovery check would be a fiction.
# Only data pins are timed here, and recovery must be signed off after the reset
# tree is built.
set_false_path -to [all_registers -async_pins]
