rtl/checkers/dmsc_maint_checker.sv
rtl/checkers/dmsc_maint_walker_checker.sv
