# Synthesis setup margin

# Synthesis keeps no setup margin of its own and stops improving a path once
# it meets the clock. Read after lsc_top.sdc in synthesis only, this asks for
# the 3 ns that placement and routing need on top of the 0.25 ns setup
# uncertainty of lsc_top.sdc. The results are timed against lsc_top.sdc alone.
set_clock_uncertainty -setup 3.25 [get_clocks clk]
