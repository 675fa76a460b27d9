rtl/lsc_dec_pkg.sv
rtl/lsc_dec_cfg_if.sv
rtl/lsc_dec_gwr_if.sv
rtl/lsc_dec_gword_if.sv
rtl/lsc_dec_gvert_if.sv
rtl/lsc_dec_optab_if.sv
rtl/lsc_dec_lwr_if.sv
rtl/lsc_dec_lrd_if.sv
rtl/lsc_dec_win_if.sv
rtl/lsc_dec_corr_if.sv
rtl/lsc_dec_event_if.sv
rtl/lsc_dec_engine_pkg.sv
rtl/lsc_dec_vstate_if.sv
rtl/lsc_dec_ctab_if.sv
rtl/lsc_dec_fetch_if.sv
rtl/lsc_dec_list_if.sv
rtl/lsc_dec_fifo.sv
rtl/lsc_dec_ram_1r1w.sv
rtl/lsc_dec_ram_1p.sv
rtl/lsc_dec_regs.sv
rtl/lsc_dec_graph_check.sv
rtl/lsc_dec_graph.sv
rtl/lsc_dec_ingest_mask.sv
rtl/lsc_dec_ingest.sv
rtl/lsc_dec_layers.sv
rtl/lsc_dec_fetch.sv
rtl/lsc_dec_grow.sv
rtl/lsc_dec_peel.sv
rtl/lsc_dec_engine.sv
rtl/lsc_dec_commit.sv
rtl/lsc_dec_top.sv
