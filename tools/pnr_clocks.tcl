# =============================================================================
# pnr_clocks.tcl : port clocks that follow the unit's clock tree
# =============================================================================

# The flow sources this before each step from the clock tree on. The virtual
# port clocks of the constraints take the clock arrival at the unit's own
# registers as source latency, and keep following it through every repair
# and report of the step, so write_sdc carries the latest values onward.
# The late value is the last arrival rather than the last early one, so that
# the skew of the tree is not given to input paths in the setup check.
align_virtual_clocks -follow -late_arrivals
