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
read_slang lsc_pkg.sv lsc_sched_pkg.sv lsc_alloc_if.sv lsc_plan_if.sv lsc_link_ctl_if.sv lsc_sched_request.sv lsc_sched_patch.sv lsc_sched_plan.sv lsc_sched_grant.sv lsc_sched_xlink.sv lsc_sched_grant_formal.sv --top lsc_sched_grant_formal
prep -top lsc_sched_grant_formal
memory_map
opt -fast

[files]
../../rtl/lsc_pkg.sv
../../rtl/lsc_sched_pkg.sv
../../rtl/lsc_alloc_if.sv
../../rtl/lsc_plan_if.sv
../../rtl/lsc_link_ctl_if.sv
../../rtl/lsc_sched_request.sv
../../rtl/lsc_sched_patch.sv
../../rtl/lsc_sched_plan.sv
../../rtl/lsc_sched_grant.sv
../../rtl/lsc_sched_xlink.sv
lsc_sched_grant_formal.sv
