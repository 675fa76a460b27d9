# D05, RAM wrapper: a read that no client asked for does not change the data
# of the next read that a client asked for. The wrapper is driven twice with
# the same writes and read addresses, on the gate side with extra reads in any
# cycle, and the read data is compared only in the cycle after a requested
# read.

# The macro simulation model holds $error calls that neither Verilog frontend
# reads, so the macros are replaced by lsc_dec_sram_2p_formal. It keeps the
# model's write, masking and read behaviour at the pins the wrapper ties, and
# a read of the word written in the same cycle returns any word where the
# simulation model returns X. The wrapper runs at 16 words of 8 bits, because
# the store's 1,024 words of 192 bits are far too many state bits for PDR
# (4 words of 192 bits did not finish in 15 minutes). Both sizes use one macro
# tile in depth, and the data bits do not interact. Both sides start with
# every register and word at zero. Any other start can be loaded by writes
# before the first extra read, except for the registers that every read
# reloads.
[gold]
read_slang --top lsc_dec_ram_reads -G Depth=16 -G Width=8 -G ExtraReads=0 --blackboxed-module lsc_dec_sram_2p_model -f gold.f lsc_dec_ram_reads.sv
read_verilog -sv -formal lsc_dec_sram_2p_formal.sv
chtype -map lsc_dec_sram_2p_model lsc_dec_sram_2p_formal
hierarchy -top lsc_dec_ram_reads
prep -top lsc_dec_ram_reads
flatten
memory_map
opt -full
opt_clean
setundef -anyseq
setundef -zero -init

[gate]
read_slang --top lsc_dec_ram_reads -G Depth=16 -G Width=8 -G ExtraReads=1 --blackboxed-module lsc_dec_sram_2p_model -f gate.f lsc_dec_ram_reads.sv
read_verilog -sv -formal lsc_dec_sram_2p_formal.sv
chtype -map lsc_dec_sram_2p_model lsc_dec_sram_2p_formal
hierarchy -top lsc_dec_ram_reads
prep -top lsc_dec_ram_reads
flatten
memory_map
opt -full
opt_clean
setundef -anyseq
setundef -zero -init

# Keep the wrapper and the read flag in one partition, because the wrapper's
# state differs on the two sides while a held-back write waits
[match *]
gold-nomatch u_ram.*
gate-nomatch u_ram.*
gold-nomatch read_q
gate-nomatch read_q
gold-nomatch ram_data
gate-nomatch ram_data

[strategy pdr]
use sby
engine abc pdr
