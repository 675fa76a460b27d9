rtl/checkers/lsc_sched_checker.sv
rtl/checkers/lsc_ingest_checker.sv
rtl/checkers/lsc_bmap_checker.sv
rtl/checkers/lsc_frame_checker.sv
rtl/checkers/lsc_ffwd_checker.sv
rtl/checkers/lsc_regs_checker.sv
rtl/checkers/lsc_parity_checker.sv
rtl/checkers/lsc_commit_checker.sv
rtl/checkers/lsc_link_checker.sv
