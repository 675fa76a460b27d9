# D15, engine: the row-fetch list's count is tied to zero, and no unit reads
# it, so synthesis of either side leaves the same logic.

# The RAM wrappers are the same on both sides, so they are read as black
# boxes whose inputs must match.
[gold]
read_slang --top lsc_dec_engine --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w --blackboxed-module lsc_dec_ram_1p -f gold.f
prep -top lsc_dec_engine
flatten
opt_clean

[gate]
read_slang --top lsc_dec_engine --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w --blackboxed-module lsc_dec_ram_1p -f gate.f
prep -top lsc_dec_engine
flatten
opt_clean

# Prove the whole unit in one partition, because its fragments number in the
# tens of thousands and each would be solved alone
[collect *]
group *

[strategy sat]
use sat
depth 2
