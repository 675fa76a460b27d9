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
read_slang lsc_pkg.sv lsc_cond_if.sv lsc_otab_if.sv lsc_commit_if.sv lsc_frame_if.sv lsc_ffwd.sv lsc_ffwd_formal.sv --top lsc_ffwd_formal
prep -top lsc_ffwd_formal
memory_map
opt -fast

[files]
../../rtl/lsc_pkg.sv
../../rtl/lsc_cond_if.sv
../../rtl/lsc_otab_if.sv
../../rtl/lsc_commit_if.sv
../../rtl/lsc_frame_if.sv
../../rtl/lsc_ffwd.sv
lsc_ffwd_formal.sv
