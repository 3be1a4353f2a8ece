+incdir+dv/unit/common
dv/unit/error_log/tb_error_log.sv
dv/unit/error_log/tb.sv
