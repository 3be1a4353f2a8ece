+incdir+rtl
+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/checkers/common_checkers.f
rtl/slice/dmsc_snoop_engine.v
rtl/checkers/dmsc_snoop_engine_checker.sv
dv/unit/datapath/tb_snoop_engine.sv
