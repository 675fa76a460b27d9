-f rtl/lsc.f
-f rtl/checkers.f
-f rtl/lsc_dec_sram_models.f
-f rtl/lsc_dec.f
-f rtl/lsc_dec_checkers.f
+incdir+dv/sys
+incdir+dv/sys/tests
dv/tb/lsc_tb_pkg.sv
dv/dec/tb/lsc_dec_tb_pkg.sv
dv/dec/tb/lsc_dec_graph_builder.sv
dv/dec/tb/lsc_dec_errors.sv
dv/dec/tb/lsc_dec_model.sv
dv/tb/lsc_apb_bfm.sv
dv/tb/lsc_lane_bfm.sv
dv/tb/lsc_seq_bfm.sv
dv/tb/lsc_timebase.sv
dv/sys/lsc_sys_tb.sv
