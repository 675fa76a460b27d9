# D03, ingest: recv_q is also loaded in every cycle at a header without a
# beat. recv_hdr takes every field from the beat and the graph port while at
# a header, and is used only at frame_end. A frame that ends after its header
# beat reads recv_q as both sides loaded it at that header.

# The RAM wrappers are read as black boxes and replaced on both sides by a
# model that returns a word given at the top, so a read can return any word,
# the same on both sides. Their write and read ports become outputs so that
# they are compared. Every register starts at its reset value, because the
# proof holds only for states reached from reset. recv_q has no reset and
# starts free on each side.
[gold]
read_slang --top lsc_dec_ingest --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w -f gold.f
read_verilog -sv lsc_dec_ingest_ram.sv
chtype -map lsc_dec_ram_1r1w lsc_dec_ingest_ram
setparam -unset MacroDepth -unset MacroWidth -unset MacroAddrW -unset DepthTiles -unset WidthTiles -unset TileW -unset FullAddrW -unset PadWidth -unset tile -unset column t:lsc_dec_ingest_ram
hierarchy -top lsc_dec_ingest -purge_lib
prep -top lsc_dec_ingest
flatten
expose -input w:u_event_words.word w:u_headers.word w:u_erasures.word w:u_mask.u_words.word
expose w:u_event_words.wr_* w:u_event_words.rd_en w:u_event_words.rd_addr
expose w:u_headers.wr_* w:u_headers.rd_en w:u_headers.rd_addr
expose w:u_erasures.wr_* w:u_erasures.rd_en w:u_erasures.rd_addr
expose w:u_mask.u_words.wr_* w:u_mask.u_words.rd_en w:u_mask.u_words.rd_addr
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang --top lsc_dec_ingest --allow-toplevel-iface-ports --blackboxed-module lsc_dec_ram_1r1w -f gate.f
read_verilog -sv lsc_dec_ingest_ram.sv
chtype -map lsc_dec_ram_1r1w lsc_dec_ingest_ram
setparam -unset MacroDepth -unset MacroWidth -unset MacroAddrW -unset DepthTiles -unset WidthTiles -unset TileW -unset FullAddrW -unset PadWidth -unset tile -unset column t:lsc_dec_ingest_ram
hierarchy -top lsc_dec_ingest -purge_lib
prep -top lsc_dec_ingest
flatten
expose -input w:u_event_words.word w:u_headers.word w:u_erasures.word w:u_mask.u_words.word
expose w:u_event_words.wr_* w:u_event_words.rd_en w:u_event_words.rd_addr
expose w:u_headers.wr_* w:u_headers.rd_en w:u_headers.rd_addr
expose w:u_erasures.wr_* w:u_erasures.rd_en w:u_erasures.rd_addr
expose w:u_mask.u_words.wr_* w:u_mask.u_words.rd_en w:u_mask.u_words.rd_addr
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

# Leave recv_q unmatched together with beat_q, skip_q and the header and
# frame end terms built from them, so that each partition that reads recv_q
# holds both sides' frame state. Its invariant is that the two sides agree on
# recv_q whenever beat_q is not zero. recv_hdr, the gap test and the pairing
# terms of the mask unit are left out too, because they differ between the
# sides outside frame_end and are equal only at it.
[match lsc_dec_ingest]
gold-nomatch recv_q
gate-nomatch recv_q
gold-nomatch recv_hdr
gate-nomatch recv_hdr
gold-nomatch recv_gap
gate-nomatch recv_gap
gold-nomatch done_entry
gate-nomatch done_entry
gold-nomatch beat_q
gate-nomatch beat_q
gold-nomatch beat_next
gate-nomatch beat_next
gold-nomatch skip_q
gate-nomatch skip_q
gold-nomatch skip_next
gate-nomatch skip_next
gold-nomatch at_header
gate-nomatch at_header
gold-nomatch frame_end
gate-nomatch frame_end
gold-nomatch pair_*
gate-nomatch pair_*
gold-nomatch u_mask.pair_*
gate-nomatch u_mask.pair_*
gold-nomatch u_mask.match
gate-nomatch u_mask.match
gold-nomatch u_mask.next_four
gate-nomatch u_mask.next_four

# Give the readers the logic of the header load enable (one net under three
# names) and of the mask release, which are still proved equal on their own.
# A cut at either would free the load of recv_q or the release of a page
# from the frame state.
[partition lsc_dec_ingest]
amend gword.layer_start
amend header_wr_en
amend u_headers.wr_en
amend u_mask.release_hit

# Hand a partition that the SAT solver does not finish in 10 s to PDR, which
# finds the invariant on recv_q
[strategy sat]
use sat
depth 2
timeout 10

[strategy pdr]
use sby
engine abc pdr
