# M37, scheduler: split_id is read only for an owner pairing, and the GO that
# makes a pairing the owner writes split_id to zero, so the value given by the
# reservation of a partner is never seen.

# The pairings and their grants are proved together, because the grant unit
# holds the one reader of split_id. Buffers between port aliases are left
# out, so that each net is proved once. Every register starts at its reset
# value.
[options]
insbuf off

[gold]
read_slang --top lsc_sched_pairs --allow-toplevel-iface-ports -f gold.f lsc_sched_pairs.sv
prep -top lsc_sched_pairs
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
splitnets w:*pair w:*pair_next

[gate]
read_slang --top lsc_sched_pairs --allow-toplevel-iface-ports -f gate.f lsc_sched_pairs.sv
prep -top lsc_sched_pairs
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
splitnets w:*pair w:*pair_next

# Keep split_id (bits 4 to 11 of each 41-bit pairing) and role (bits 36 and
# 37) out of the matched nets, under every name of the pairing register, so
# that both fields share one partition and the solver can relate them. Loop
# variables hold only their last iteration's value and would cut that
# relation too.
[match *]
gold-nomatch /(.*\.)?pair(_next)?\[(4|5|6|7|8|9|10|11|36|37|45|46|47|48|49|50|51|52|77|78|86|87|88|89|90|91|92|93|118|119|127|128|129|130|131|132|133|134|159|160|168|169|170|171|172|173|174|175|200|201|209|210|211|212|213|214|215|216|241|242|250|251|252|253|254|255|256|257|282|283|291|292|293|294|295|296|297|298|323|324)\]/
gate-nomatch /(.*\.)?pair(_next)?\[(4|5|6|7|8|9|10|11|36|37|45|46|47|48|49|50|51|52|77|78|86|87|88|89|90|91|92|93|118|119|127|128|129|130|131|132|133|134|159|160|168|169|170|171|172|173|174|175|200|201|209|210|211|212|213|214|215|216|241|242|250|251|252|253|254|255|256|257|282|283|291|292|293|294|295|296|297|298|323|324)\]/
gold-nomatch /.*\$.*/
gate-nomatch /.*\$.*/

# Hand a partition that the SAT solver does not finish in 10 s to PDR, where
# signal correspondence first merges the registers that are equal
[strategy sat]
use sat
depth 5
timeout 10

[strategy pdr]
use sby
engine abc scorr; pdr
