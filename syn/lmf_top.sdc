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

# Reset
# Where the design holds the reset synchronizer (lmf_top, lmf_top_min), rst_n is
# the raw asynchronous reset. It reaches only the synchronizer's clear pins and
# the chain retimes its release, so no path from it is timed. A unit's rst_n is
# the synchronizer's output, launched by a flop at the top, so it is timed like
# any other input.
set_input_delay -clock clk -max [expr {0.30 * $clk_period}] [get_ports rst_n]
set_input_delay -clock clk -min [expr {0.05 * $clk_period}] [get_ports rst_n]
if {[llength [get_cells -quiet u_rst_sync*]] > 0} {
  set_false_path -from [get_ports rst_n]
}

# Recovery and removal
# Synthesis sees the synchronized reset as one unbuffered net to thousands of
# clear pins, so a recovery check there would be a fiction and only data pins
# are timed. The layout flow (which defines RESULTS_DIR) buffers that net during
# placement and times the routed design, so it checks recovery and removal.
if {![info exists ::env(RESULTS_DIR)]} {
  set_false_path -to [all_registers -async_pins]
}
