rtl/lsc_dec_pkg.sv
rtl/lsc_dec_cfg_if.sv
rtl/lsc_dec_gwr_if.sv
rtl/lsc_dec_optab_if.sv
rtl/lsc_dec_event_if.sv
rtl/lsc_dec_regs.sv
rtl/checkers/lsc_dec_regs_checker.sv
dv/dec/unit/lsc_dec_regs_tb.sv
