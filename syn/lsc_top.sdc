# Ferrite-LSC timing constraints

# Clock
set clock_period 15.625
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.05 [get_clocks clk]

# Port budgets
# The sequencer, the host and the chip timebase are taken to leave 70% of the
# period to the block at each port, and their fastest register to need 0.6 ns
# from the clock edge.
set input_max [expr {0.30 * $clock_period}]
set input_min 0.60
set output_max [expr {0.30 * $clock_period}]
set output_min -0.10

# Ports that meet a neighbor tile or the decoder, both of which use these
# budgets too.
# Together the two sides' budgets fill one period less the setup uncertainty.
# The driving side gets the larger share, because a valid or data output is
# forced low from rst_n in the first cycle of reset and so carries the reset
# input's own budget as well. The input minimum is the 0.1 ns hold that the
# other block's output minimum guarantees.
set peer_output_budget 8.75
set peer_input_budget [expr {$clock_period - 0.25 - $peer_output_budget}]
set peer_output_max [expr {$clock_period - $peer_output_budget}]
set peer_input_max [expr {$clock_period - $peer_input_budget}]
set peer_input_min 0.10
set peer_inputs [get_ports {ev_tready cor_tvalid cor_tdata* east_rx_valid east_rx_data* west_rx_valid west_rx_data*}]
set peer_outputs [get_ports {mask_tvalid mask_tdata* mask_tlast ev_tvalid ev_tdata* ev_tlast cor_tready east_tx_valid east_tx_data* west_tx_valid west_tx_data*}]

# Inputs
# The synchronous reset rst_n is timed like any data input, with no false path.
# It leaves the chip's reset synchronizer on clk, and a release that missed the
# edge at some registers would let part of the block start a cycle late.
set data_inputs [lsearch -inline -all -not -exact [all_inputs] [get_ports clk]]
set_input_delay -clock clk -max $input_max $data_inputs
set_input_delay -clock clk -min $input_min $data_inputs
set_input_delay -clock clk -max $peer_input_max $peer_inputs
set_input_delay -clock clk -min $peer_input_min $peer_inputs

# Outputs
# The minimum output delay is negative because it stands for the hold time of
# the receiving register, which the block's clock-to-output delay must cover.
set_output_delay -clock clk -max $output_max [all_outputs]
set_output_delay -clock clk -min $output_min [all_outputs]
set_output_delay -clock clk -max $peer_output_max $peer_outputs
