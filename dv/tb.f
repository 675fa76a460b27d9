+incdir+dv/tb
+incdir+dv/tests
dv/tb/lsc_tb_pkg.sv
dv/tb/lsc_link_pkg.sv
dv/tb/lsc_model.sv
dv/tb/lsc_apb_bfm.sv
dv/tb/lsc_lane_bfm.sv
dv/tb/lsc_seq_bfm.sv
dv/tb/lsc_dec_bfm.sv
dv/tb/lsc_timebase.sv
dv/tb/lsc_neighbor_bfm.sv
dv/tb/lsc_link_monitor.sv
dv/tb/lsc_seam_monitor.sv
dv/tb/tb.sv
