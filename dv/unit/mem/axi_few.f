-GXBAR=0
-GSLICES=3
-GMEM_PORTS=8
-GAXI_READS=5
-GAXI_WRITES=3
-GSEED=103
+incdir+dv/unit/common
dv/unit/mem/tb_axi_master.sv
dv/unit/mem/tb_mem_xbar.sv
dv/unit/mem/tb.sv
