rtl/lsc_dec_pkg.sv
rtl/lsc_dec_gvert_if.sv
rtl/lsc_dec_lrd_if.sv
rtl/lsc_dec_win_if.sv
rtl/lsc_dec_corr_if.sv
rtl/lsc_dec_engine_pkg.sv
rtl/lsc_dec_vstate_if.sv
rtl/lsc_dec_ctab_if.sv
rtl/lsc_dec_fetch_if.sv
rtl/lsc_dec_list_if.sv
rtl/lsc_dec_ram_1p.sv
rtl/lsc_dec_fetch.sv
rtl/lsc_dec_grow.sv
rtl/lsc_dec_peel.sv
rtl/lsc_dec_engine.sv
-f rtl/lsc_dec_sram_models.f
dv/dec/unit/lsc_dec_engine_tb.sv
rtl/checkers/lsc_dec_engine_checker.sv
