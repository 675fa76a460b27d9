+incdir+dv/dec/tb
+incdir+dv/dec/tests
dv/dec/tb/lsc_dec_tb_pkg.sv
dv/dec/tb/lsc_dec_graph_builder.sv
dv/dec/tb/lsc_dec_errors.sv
dv/dec/tb/lsc_dec_model.sv
dv/tb/lsc_apb_bfm.sv
dv/dec/tb/lsc_dec_mask_bfm.sv
dv/dec/tb/lsc_dec_event_bfm.sv
dv/dec/tb/lsc_dec_sink_bfm.sv
dv/dec/tb/lsc_dec_tb.sv
