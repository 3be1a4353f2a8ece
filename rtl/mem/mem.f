rtl/mem/dmsc_mem_port_hash.v
rtl/mem/dmsc_mem_slice_to_port.v
rtl/mem/dmsc_mem_port_to_slice.v
rtl/mem/dmsc_mem_xbar_read.v
rtl/mem/dmsc_mem_xbar_write.v
rtl/mem/dmsc_axi_id_pool.v
rtl/mem/dmsc_axi_master.v
