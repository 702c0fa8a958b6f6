# =============================================================================
# synth_margin.sdc : setup margin that only synthesis reads
# =============================================================================

# Synthesis sizes each path to its own estimate of the layout, and the
# placed top then loses 100 to 300 ps on paths whose RTL did not change, as
# wires and repair buffers land differently. Synthesis therefore builds for
# a core period shorter by this margin. Placement and layout read
# constraints.sdc alone and time the stated periods.
set synth_setup_margin 300

set_clock_uncertainty -setup $synth_setup_margin [get_clocks clk_core]
