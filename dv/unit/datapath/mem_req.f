+incdir+rtl
+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/checkers/common_checkers.f
rtl/slice/dmsc_mem_req_victim_buffer.v
rtl/slice/dmsc_mem_req_write_table.v
rtl/slice/dmsc_mem_req_failed_table.v
rtl/slice/dmsc_mem_req_read_issue.v
rtl/slice/dmsc_mem_req.v
rtl/checkers/dmsc_mem_req_checker.sv
rtl/checkers/dmsc_mem_req_write_table_checker.sv
rtl/checkers/dmsc_mem_req_victim_buffer_checker.sv
rtl/checkers/dmsc_mem_req_read_issue_checker.sv
rtl/checkers/dmsc_mem_req_failed_table_checker.sv
dv/unit/datapath/tb_mem_req.sv
