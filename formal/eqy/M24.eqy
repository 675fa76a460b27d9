# M24, feed-forward: in_port_q of a freed entry is read only once the entry
# is valid again, and allocation clears it first.

# Start every register at its reset value, because the proof holds only for
# states reached from reset. Map the entry arrays to registers, which the PDR
# strategy needs.
[gold]
read_slang --top lsc_ffwd_ports --allow-toplevel-iface-ports -f gold.f lsc_ffwd_ports.sv
prep -top lsc_ffwd_ports
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top lsc_ffwd_ports --allow-toplevel-iface-ports -f gate.f lsc_ffwd_ports.sv
prep -top lsc_ffwd_ports
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Match the wrapper's ports alone, so that every partition holds the whole
# unit from reset. The lookup interface inside the wrapper is left out,
# because its nets carry the same names as the flat lookup ports once the
# miter is built. A cut at any net of an entry's life (allocation, issue,
# release) lets the two sides free, issue or allocate an entry apart, and the
# SAT strategy cannot prove a partition that holds registers of both sides.
[match *]
gold-nomatch u_ffwd.*
gate-nomatch u_ffwd.*
gold-nomatch otab.*
gate-nomatch otab.*

# Prove every output in one run, because each partition of this kind takes
# its own model of the whole unit
[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
