# D29, growth: a new cluster-table entry is written with bnd_edge all ones
# instead of zero. Its bnd_valid and touches are clear, and no reader uses
# bnd_edge of such an entry. Growth ranks a root's boundary edge only while
# bnd_valid is set, compares the edges of two roots in a merge only while
# both are valid, and otherwise moves bnd_edge together with its bnd_valid.
# touches is set only together with bnd_valid. Peeling copies bnd_edge into
# the root's order entry with has_edge taken from touches, so a root without
# a boundary edge stops at its parity test. Up to there its edge number is
# only compared with the edge down, which neither zero nor all ones is.

# The proof runs on growth and peeling with the cluster table and the list
# RAM as register models, shared as in the engine. Fetch results, vertex
# state reads, graph entries, layer rows and the window controls are inputs,
# the same on both sides. The models return a word in the cycle after its
# read and hold it through a write, as the RAM wrapper does. The RAM unit
# testbench checks the wrapper against that behaviour in simulation, and
# this proof does not.

# Witness nets in the models and in modules bound into both units carry the
# invariant through the table and through every register that holds an entry
# read from it. Both sides agree on bnd_valid and touches, on bnd_edge under
# either flag, and on whether bnd_edge is the edge down, and likewise on
# has_edge and edge_num of order entries. Two facts of the unchanged RTL
# alone, touches only with bnd_valid and no node past its parity test
# without an edge, are matched against zero on the gate side. The witnesses
# are matched and the changed fields are not, so the induction assumes the
# invariant in one cycle and proves it in the next. The RAMs have no reset,
# so the proof holds from equal table and list contents that meet the
# invariant, such as all zero. The engine writes every entry in its load
# before reading it, which this proof does not show.

# Proved at reduced sizes, MaxDefects = 8 and MaxMembers = 16, which the
# shell lines below write into a copy of the package. At the full sizes of
# 1024 and 4096 the single partition ran the solver out of memory, and at 64
# and 256 its induction step was still open after 25 minutes.

[gold]
!sed -E -e 's/(MaxDefects =) [0-9]+;/\1 8;/' -e 's/(MaxMembers =) [0-9]+;/\1 16;/' gold/rtl/lsc_dec_pkg.sv > gold_pkg.sv
!grep -q 'MaxDefects = 8;' gold_pkg.sv && grep -q 'MaxMembers = 16;' gold_pkg.sv
read_slang --top lsc_dec_union_find --allow-toplevel-iface-ports gold_pkg.sv gold/rtl/lsc_dec_gvert_if.sv gold/rtl/lsc_dec_lrd_if.sv gold/rtl/lsc_dec_corr_if.sv gold/rtl/lsc_dec_engine_pkg.sv gold/rtl/lsc_dec_vstate_if.sv gold/rtl/lsc_dec_ctab_if.sv gold/rtl/lsc_dec_fetch_if.sv gold/rtl/lsc_dec_list_if.sv gold/rtl/lsc_dec_grow.sv gold/rtl/lsc_dec_peel.sv lsc_dec_ctab_ram.sv lsc_dec_lists_ram.sv lsc_dec_bound_witness.sv lsc_dec_union_find.sv
prep -top lsc_dec_union_find
flatten
opt_clean
splitnets w:u_grow.entry_a_q w:u_grow.entry_b_q w:u_grow.child_q w:u_peel.root_q w:u_peel.node_q

# The gate side ties the two one-sided witnesses to zero
[gate]
!sed -E -e 's/(MaxDefects =) [0-9]+;/\1 8;/' -e 's/(MaxMembers =) [0-9]+;/\1 16;/' gate/rtl/lsc_dec_pkg.sv > gate_pkg.sv
!grep -q 'MaxDefects = 8;' gate_pkg.sv && grep -q 'MaxMembers = 16;' gate_pkg.sv
read_slang --top lsc_dec_union_find --allow-toplevel-iface-ports -D MUTANT_SIDE gate_pkg.sv gate/rtl/lsc_dec_gvert_if.sv gate/rtl/lsc_dec_lrd_if.sv gate/rtl/lsc_dec_corr_if.sv gate/rtl/lsc_dec_engine_pkg.sv gate/rtl/lsc_dec_vstate_if.sv gate/rtl/lsc_dec_ctab_if.sv gate/rtl/lsc_dec_fetch_if.sv gate/rtl/lsc_dec_list_if.sv gate/rtl/lsc_dec_grow.sv gate/rtl/lsc_dec_peel.sv lsc_dec_ctab_ram.sv lsc_dec_lists_ram.sv lsc_dec_bound_witness.sv lsc_dec_union_find.sv
prep -top lsc_dec_union_find
flatten
opt_clean
splitnets w:u_grow.entry_a_q w:u_grow.entry_b_q w:u_grow.child_q w:u_peel.root_q w:u_peel.node_q

# Leave out every net that carries the changed fields, bnd_edge, bnd_valid
# and touches of cluster entries (bits 0 to 2, 18 and 34) and edge_num and
# has_edge of order entries (bits 1 to 4). Peeling's edge decode is left out
# too, because it differs for a root without an edge until its parity test.
[match *]
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/
gold-nomatch /ctab_(grow\.|peel\.)?(rdata|wdata)/
gate-nomatch /ctab_(grow\.|peel\.)?(rdata|wdata)/
gold-nomatch /(list_|order\.)(rdata|wdata)/
gate-nomatch /(list_|order\.)(rdata|wdata)/
gold-nomatch /u_(clusters|lists)\.(rdata|wdata|write_entry|write_word|write_bound|read_entry|read_word|read_bound|read_bound_q|bound_all|.*\.bound_q)/
gate-nomatch /u_(clusters|lists)\.(rdata|wdata|write_entry|write_word|write_bound|read_entry|read_word|read_bound|read_bound_q|bound_all|.*\.bound_q)/
gold-nomatch /u_grow\.(merged|root_rank|ctab\.(rdata|wdata)|u_witness\.(entry_a_q|entry_b_q|child_q))/
gate-nomatch /u_grow\.(merged|root_rank|ctab\.(rdata|wdata)|u_witness\.(entry_a_q|entry_b_q|child_q))/
gold-nomatch /u_grow\.(entry_a_q|entry_b_q|child_q)\[(0|1|2|18|34)\]/
gate-nomatch /u_grow\.(entry_a_q|entry_b_q|child_q)\[(0|1|2|18|34)\]/
gold-nomatch /u_peel\.(root_entry|ord_rdata|ord_wdata|spatial|other_slot|carry_edge|beat|ctab\.(rdata|wdata)|order\.(rdata|wdata)|u_witness\.(root_q|node_q|state_q))/
gate-nomatch /u_peel\.(root_entry|ord_rdata|ord_wdata|spatial|other_slot|carry_edge|beat|ctab\.(rdata|wdata)|order\.(rdata|wdata)|u_witness\.(root_q|node_q|state_q))/
gold-nomatch /u_peel\.(root_q|node_q)\[(1|2|3|4)\]/
gate-nomatch /u_peel\.(root_q|node_q)\[(1|2|3|4)\]/

# Keep the whole design in one partition, so that the induction sees every
# witness together
[collect *]
group *

[strategy sat]
use sat
depth 2
