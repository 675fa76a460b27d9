[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 12
timeout 540

[engines]
smtbmc bitwuzla

[script]
read_slang lsc_pkg.sv lsc_cadence_if.sv lsc_alloc_if.sv lsc_parity_res_if.sv lsc_otab_if.sv lsc_frame_if.sv lsc_commit_if.sv lsc_event_if.sv lsc_commit_otab.sv lsc_commit.sv lsc_commit_formal.sv --top lsc_commit_formal
prep -top lsc_commit_formal
memory_map
opt -fast

[files]
../../rtl/lsc_pkg.sv
../../rtl/lsc_cadence_if.sv
../../rtl/lsc_alloc_if.sv
../../rtl/lsc_parity_res_if.sv
../../rtl/lsc_otab_if.sv
../../rtl/lsc_frame_if.sv
../../rtl/lsc_commit_if.sv
../../rtl/lsc_event_if.sv
../../rtl/lsc_commit_otab.sv
../../rtl/lsc_commit.sv
lsc_commit_formal.sv
