# M14, ingest: lane_bank selects one of the three banks and takes its value
# from the cadence's open_bank, which never holds 3. The unit alone is not
# equivalent, so the proof drives it from the scheduler cadence.

# The round buffer banks are the same module on both sides and lie after the
# changed line, so they are read as black boxes whose inputs must match. The
# event frame builder stays in, because a black box input at open_bank would
# cut the bank select from its driver. The bank selects start at their reset
# value, which the simulation of the reset cannot set once the design holds
# black boxes.
[gold]
read_slang --top lsc_ingest_cadence --allow-toplevel-iface-ports --blackboxed-module lsc_ingest_bank -f gold.f lsc_ingest_cadence.sv
prep -top lsc_ingest_cadence
flatten
memory_map
opt_clean
setattr -set init 2'b00 w:*lane_bank w:*open_bank

[gate]
read_slang --top lsc_ingest_cadence --allow-toplevel-iface-ports --blackboxed-module lsc_ingest_bank -f gate.f lsc_ingest_cadence.sv
prep -top lsc_ingest_cadence
flatten
memory_map
opt_clean
setattr -set init 2'b00 w:*lane_bank w:*open_bank

# Keep the bank registers inside one partition with their drivers, under
# every name that flattening gives them
[match *]
gold-nomatch *lane_bank*
gate-nomatch *lane_bank*
gold-nomatch *open_bank*
gate-nomatch *open_bank*
gold-nomatch *push_cur_bank*
gate-nomatch *push_cur_bank*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
