[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 16
timeout 540

[engines]
prove: abc pdr
cover: smtbmc bitwuzla

[script]
read_slang lsc_pkg.sv lsc_parity_xlink.sv lsc_parity_xlink_formal.sv --top lsc_parity_xlink_formal
prep -top lsc_parity_xlink_formal
memory_map
opt -fast

[files]
../../rtl/lsc_pkg.sv
../../rtl/lsc_parity_xlink.sv
lsc_parity_xlink_formal.sv
