rtl/checkers/dmsc_axi_master_checker.sv
rtl/checkers/dmsc_axi_id_pool_checker.sv
rtl/checkers/dmsc_mem_slice_to_port_checker.sv
rtl/checkers/dmsc_mem_port_to_slice_checker.sv
rtl/checkers/dmsc_regs_checker.sv
rtl/checkers/dmsc_top_checker.sv
rtl/checkers/dmsc_event_counter_checker.sv
rtl/checkers/dmsc_error_log_checker.sv
rtl/checkers/dmsc_error_log_port_checker.sv
rtl/checkers/dmsc_bandwidth_regulator_checker.sv
