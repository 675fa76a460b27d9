# Synthesis setup margin

# Synthesis keeps no setup margin of its own and stops improving a path once
# it meets the clock. Read after the block's SDC in synthesis only, this asks
# for the 3 ns that placement and routing need on top of the 0.25 ns setup
# uncertainty of that SDC. The results are timed against the block's SDC
# alone.
set_clock_uncertainty -setup 3.25 [get_clocks clk]
