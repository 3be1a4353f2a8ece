-GXBAR=0
-GSLICES=16
-GMEM_PORTS=8
-GAXI_READS=256
-GAXI_WRITES=256
-GSEED=102
+incdir+dv/unit/common
dv/unit/mem/tb_axi_master.sv
dv/unit/mem/tb_mem_xbar.sv
dv/unit/mem/tb.sv
