# D26, growth: the default of the next pending edge's far vertex is all ones.
# The far vertex is taken into other_vertex_q only in StEdge while some edge
# is pending, and then the edge loop has overwritten the default, so both
# sides hold the same registers.

# The growth unit alone is enough, because the changed line reaches nothing
# outside it but through other_vertex_q. Its interfaces become ports.
[gold]
read_slang --top lsc_dec_grow --allow-toplevel-iface-ports -f gold.f
prep -top lsc_dec_grow
flatten
opt_clean

[gate]
read_slang --top lsc_dec_grow --allow-toplevel-iface-ports -f gate.f
prep -top lsc_dec_grow
flatten
opt_clean

# Keep the changed default inside the partition of the register it feeds,
# where the pending test that selects it lies too
[match *]
gold-nomatch *next_other*
gate-nomatch *next_other*

[strategy sat]
use sat
depth 2
