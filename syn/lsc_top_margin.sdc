# Synthesis setup margin

# Synthesis keeps no setup margin of its own and stops improving a path once
# it meets the clock. Read after the block's SDC in synthesis only, this asks
# for 3.5 ns on top of the 0.25 ns setup uncertainty of that SDC, half a
# nanosecond more than the 3 ns that placement and routing need, because the
# phase-0 decision paths of the controller land up to a nanosecond short of
# the aim from one synthesis run to the next. The results are timed against
# the block's SDC alone.
set_clock_uncertainty -setup 3.75 [get_clocks clk]
