rtl/slice/dmsc_data_array.v
rtl/slice/dmsc_snoop_engine.v
rtl/slice/dmsc_mem_req_victim_buffer.v
rtl/slice/dmsc_mem_req_write_table.v
rtl/slice/dmsc_mem_req_failed_table.v
rtl/slice/dmsc_mem_req_read_issue.v
rtl/slice/dmsc_mem_req.v
