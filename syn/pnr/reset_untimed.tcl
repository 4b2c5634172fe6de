# ============================================================================
# reset_untimed.tcl : reset paths left out before placement
# ============================================================================

# Synthesis leaves the reset net unbuffered, one port driving every
# flip-flop, so its removal and recovery paths are not timed before
# placement has buffered it. Only the data ports are timed until then.
unset_input_delay -clock [get_clocks clk] [get_ports rst_n]
