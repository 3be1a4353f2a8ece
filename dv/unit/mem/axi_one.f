-GXBAR=0
-GSLICES=1
-GMEM_PORTS=8
-GAXI_READS=1
-GAXI_WRITES=1
-GSEED=104
+incdir+dv/unit/common
dv/unit/mem/tb_axi_master.sv
dv/unit/mem/tb_mem_xbar.sv
dv/unit/mem/tb.sv
