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

# Leave in_port_q unmatched together with valid_q and valid_d, so that one
# partition holds both sides' entry valid and port flags. Its invariant is
# that the two sides agree on valid_q and on in_port_q of every valid entry.
# A cut at valid_q or valid_d would part an entry's valid from the allocation
# that clears its flag. The last entry's ready term keeps the name of its
# loop variable and is left out too, because a cut there frees that entry's
# issue request from its valid bit. The lookup interface inside the wrapper
# is left out, because its nets carry the same names as the flat lookup
# ports.
[match *]
gold-nomatch u_ffwd.in_port_q
gate-nomatch u_ffwd.in_port_q
gold-nomatch u_ffwd.valid_q
gate-nomatch u_ffwd.valid_q
gold-nomatch u_ffwd.valid_d
gate-nomatch u_ffwd.valid_d
gold-nomatch u_ffwd.*.ready
gate-nomatch u_ffwd.*.ready
gold-nomatch otab.*
gate-nomatch otab.*

[strategy sat]
use sat
depth 2

[strategy pdr]
use sby
engine abc pdr
