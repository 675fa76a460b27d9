# M24, feed-forward: in_port_q of a freed entry is read only once the entry
# is valid again, and allocation clears it first.

# Start every register at its reset value, because the proof holds only for
# states reached from reset.
[gold]
read_slang --top lsc_ffwd_ports --allow-toplevel-iface-ports -f gold.f lsc_ffwd_ports.sv
prep -top lsc_ffwd_ports
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top lsc_ffwd_ports --allow-toplevel-iface-ports -f gate.f lsc_ffwd_ports.sv
prep -top lsc_ffwd_ports
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Keep the port and valid flags inside one partition
[match *]
gold-nomatch *in_port_q*
gate-nomatch *in_port_q*
gold-nomatch *valid_q*
gate-nomatch *valid_q*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
