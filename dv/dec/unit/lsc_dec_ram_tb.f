-f rtl/lsc_dec_sram_models.f
rtl/lsc_dec_ram_1r1w.sv
rtl/lsc_dec_ram_1p.sv
dv/dec/unit/lsc_dec_ram_tb.sv
