+incdir+dv/unit/common
dv/unit/host/tb_slice_hash.sv
dv/unit/host/tb_request_router.sv
dv/unit/host/tb_channel_xbar.sv
dv/unit/host/tb_host_port.sv
dv/unit/host/tb.sv
