[tasks]
prove_east prove
prove_west prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24
timeout 540

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
prove_east: read_slang lsc_pkg.sv lsc_link_ctl_if.sv lsc_link_rep_if.sv lsc_event_if.sv lsc_link.sv lsc_link_formal.sv --top lsc_link_formal -G Link=0
prove_west: read_slang lsc_pkg.sv lsc_link_ctl_if.sv lsc_link_rep_if.sv lsc_event_if.sv lsc_link.sv lsc_link_formal.sv --top lsc_link_formal -G Link=1
cover: read_slang lsc_pkg.sv lsc_link_ctl_if.sv lsc_link_rep_if.sv lsc_event_if.sv lsc_link.sv lsc_link_formal.sv --top lsc_link_formal
prep -top lsc_link_formal
memory_map
opt -fast

[files]
../../rtl/lsc_pkg.sv
../../rtl/lsc_link_ctl_if.sv
../../rtl/lsc_link_rep_if.sv
../../rtl/lsc_event_if.sv
../../rtl/lsc_link.sv
lsc_link_formal.sv
