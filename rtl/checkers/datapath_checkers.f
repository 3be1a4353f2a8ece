rtl/checkers/dmsc_data_array_checker.sv
rtl/checkers/dmsc_snoop_engine_checker.sv
rtl/checkers/dmsc_mem_req_checker.sv
rtl/checkers/dmsc_mem_req_write_table_checker.sv
rtl/checkers/dmsc_mem_req_victim_buffer_checker.sv
rtl/checkers/dmsc_mem_req_read_issue_checker.sv
rtl/checkers/dmsc_mem_req_failed_table_checker.sv
