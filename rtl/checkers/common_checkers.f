rtl/checkers/dmsc_credit_count_checker.sv
rtl/checkers/dmsc_credit_return_checker.sv
rtl/checkers/dmsc_fifo_checker.sv
rtl/checkers/dmsc_rr_arbiter_checker.sv
rtl/checkers/dmsc_skid_checker.sv
