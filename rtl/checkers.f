rtl/checkers/lsc_sched_checker.sv
