# D05, row readers: the growth and fetch units take the row of the layer
# store only in the cycle after their own read. On the gate side every other
# cycle gives each unit an unrelated row, and nothing the units drive may
# change.

# The engine routes the row to these two units only. The commit unit's
# reader port carries the row too but the unit never reads it, and the peel
# unit has no reader port. The interfaces of the two units become ports,
# apart from the row ports and the member list, whose width is set here. The
# unit states that say when a row is taken and the read flags are left out of
# the matching. The read requests are compared one cycle late. Both sides
# start with every register at zero, which is the reset value of those that
# have one.
[gold]
read_slang --top lsc_dec_rows_taken -G HideRows=0 --allow-toplevel-iface-ports -f gold.f lsc_dec_rows_taken.sv
prep -top lsc_dec_rows_taken
flatten
opt_clean
setundef -zero -init

[gate]
read_slang --top lsc_dec_rows_taken -G HideRows=1 --allow-toplevel-iface-ports -f gate.f lsc_dec_rows_taken.sv
prep -top lsc_dec_rows_taken
flatten
opt_clean
setundef -zero -init

# Keep each unit's row, its read request, its read flag and the state that
# takes the row in one partition, so that the solver can relate them. The
# growth unit's next state after a find is kept in too, because as a free
# input it could name the row load.
[match *]
gold-nomatch rows_*.row
gate-nomatch rows_*.row
gold-nomatch rows_*.rd_en
gate-nomatch rows_*.rd_en
gold-nomatch rd_en
gate-nomatch rd_en
gold-nomatch u_fetch.issue
gate-nomatch u_fetch.issue
gold-nomatch u_grow.found_state
gate-nomatch u_grow.found_state
gold-nomatch *_read_q
gate-nomatch *_read_q
gold-nomatch u_grow.state_q
gate-nomatch u_grow.state_q
gold-nomatch u_fetch.capture_q
gate-nomatch u_fetch.capture_q

[strategy sat]
use sat
depth 2
timeout 10

[strategy pdr]
use sby
engine abc pdr
