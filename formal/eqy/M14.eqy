# M14, ingest: lane_bank selects one of the three banks and takes its value
# from the cadence's open_bank, which never holds 3. The unit alone is not
# equivalent, so the proof drives it from the scheduler cadence.

# Start every register at its reset value, because the proof holds only for
# states reached from reset.
[gold]
read_slang --top lsc_ingest_cadence --allow-toplevel-iface-ports -f gold.f lsc_ingest_cadence.sv
prep -top lsc_ingest_cadence
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top lsc_ingest_cadence --allow-toplevel-iface-ports -f gate.f lsc_ingest_cadence.sv
prep -top lsc_ingest_cadence
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Keep the bank registers inside one partition with their drivers
[match *]
gold-nomatch *lane_bank*
gate-nomatch *lane_bank*
gold-nomatch *open_bank*
gate-nomatch *open_bank*

[strategy sat]
use sat
depth 5

[strategy pdr]
use sby
engine abc pdr
