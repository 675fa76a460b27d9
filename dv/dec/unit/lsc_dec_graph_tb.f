-f rtl/lsc_dec_sram_models.f
rtl/lsc_dec_pkg.sv
rtl/lsc_dec_gwr_if.sv
rtl/lsc_dec_gword_if.sv
rtl/lsc_dec_gvert_if.sv
rtl/lsc_dec_ram_1r1w.sv
rtl/lsc_dec_graph_check.sv
rtl/lsc_dec_graph.sv
dv/dec/unit/lsc_dec_graph_tb.sv
rtl/checkers/lsc_dec_graph_checker.sv
