rtl/checkers/lsc_dec_commit_checker.sv
