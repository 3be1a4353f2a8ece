-GXBAR=1
-GSLICES=2
-GMEM_PORTS=3
-GAXI_READS=128
-GAXI_WRITES=128
-GSEED=115
+incdir+dv/unit/common
dv/unit/mem/tb_axi_master.sv
dv/unit/mem/tb_mem_xbar.sv
dv/unit/mem/tb.sv
