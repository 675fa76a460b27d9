# D05, layers: the row RAM reads the commit port's address in every cycle
# without a read. The grow and fetch units take the row only in the cycle
# after their own read, so the proof runs on a wrapper that shows the row only
# then. D05_rows.eqy proves that for the two units.

# The RAM wrapper is read as a black box and replaced on both sides by a model
# that holds the word of a read until the next read. The word is an input of
# the top, so a read can return any word, the same on both sides, and the read
# and write addresses become outputs so that they are compared. The model
# stands for the wrapper only where the wrapper's read data depends on the
# address and the writes and not on earlier reads. D05_ram.eqy proves that at
# a reduced size, and the RAM unit testbench checks it in simulation. The
# black box keeps the wrapper's local parameters, which the model lacks, so
# they are dropped.
[gold]
read_slang --top lsc_dec_layers_used --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w -f gold.f lsc_dec_layers_used.sv
read_verilog -sv lsc_dec_layers_ram.sv
chtype -map lsc_dec_ram_1r1w lsc_dec_layers_ram
setparam -unset MacroDepth -unset MacroWidth -unset MacroAddrW -unset DepthTiles -unset WidthTiles -unset TileW -unset FullAddrW -unset PadWidth -unset tile -unset column t:lsc_dec_layers_ram
hierarchy -top lsc_dec_layers_used
prep -top lsc_dec_layers_used
flatten
expose -input w:u_layers.u_rows.word
expose w:u_layers.rd_addr w:u_layers.wr_addr
memory_map
opt_clean

[gate]
read_slang --top lsc_dec_layers_used --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w -f gate.f lsc_dec_layers_used.sv
read_verilog -sv lsc_dec_layers_ram.sv
chtype -map lsc_dec_ram_1r1w lsc_dec_layers_ram
setparam -unset MacroDepth -unset MacroWidth -unset MacroAddrW -unset DepthTiles -unset WidthTiles -unset TileW -unset FullAddrW -unset PadWidth -unset tile -unset column t:lsc_dec_layers_ram
hierarchy -top lsc_dec_layers_used
prep -top lsc_dec_layers_used
flatten
expose -input w:u_layers.u_rows.word
expose w:u_layers.rd_addr w:u_layers.wr_addr
memory_map
opt_clean

# Leave the read enable and the read data unmatched, because they differ
# until the row is shown
[match *]
gold-nomatch u_layers.rd_en
gate-nomatch u_layers.rd_en
gold-nomatch u_layers.rd_row
gate-nomatch u_layers.rd_row
gold-nomatch u_layers.u_rows.*
gate-nomatch u_layers.u_rows.*
gold-nomatch lrd_*.row
gate-nomatch lrd_*.row
gold-nomatch read_q
gate-nomatch read_q

[strategy sat]
use sat
depth 2
