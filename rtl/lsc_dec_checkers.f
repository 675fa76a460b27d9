rtl/checkers/lsc_dec_commit_checker.sv
rtl/checkers/lsc_dec_fifo_checker.sv
rtl/checkers/lsc_dec_regs_checker.sv
rtl/checkers/lsc_dec_graph_checker.sv
rtl/checkers/lsc_dec_ingest_checker.sv
rtl/checkers/lsc_dec_ingest_mask_checker.sv
rtl/checkers/lsc_dec_layers_checker.sv
rtl/checkers/lsc_dec_engine_checker.sv
