# Ferrite-LSC decoder timing constraints

# Clock
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# Port budgets
# The controller, the sequencer and the host launch and capture on clk too.
# Each side of a port gets 30% of the period for its own logic, and the
# fastest register outside is taken to need 0.6 ns from the clock edge.
set input_max [expr {0.30 * $clock_period}]
set input_min 0.60
set output_max [expr {0.30 * $clock_period}]
set output_min -0.10

# Inputs
# The synchronous reset rst_n is timed like any data input, with no false path.
# It leaves the chip's reset synchronizer on clk, and a release that missed the
# edge at some registers would let part of the block start a cycle late.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs

# Outputs
# The minimum output delay is negative because it stands for the hold time of
# the receiving register, which the block's clock-to-output delay must cover.
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
