-f rtl/lsc_dec_sram_models.f
rtl/lsc_dec_pkg.sv
rtl/lsc_dec_cfg_if.sv
rtl/lsc_dec_gword_if.sv
rtl/lsc_dec_optab_if.sv
rtl/lsc_dec_lwr_if.sv
rtl/lsc_dec_lrd_if.sv
rtl/lsc_dec_event_if.sv
rtl/lsc_dec_ram_1r1w.sv
rtl/lsc_dec_ingest_mask.sv
rtl/lsc_dec_ingest.sv
rtl/lsc_dec_layers.sv
rtl/checkers/lsc_dec_ingest_checker.sv
rtl/checkers/lsc_dec_ingest_mask_checker.sv
rtl/checkers/lsc_dec_layers_checker.sv
dv/dec/unit/lsc_dec_ingest_tb.sv
