+incdir+rtl
+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/checkers/common_checkers.f
rtl/slice/dmsc_data_array.v
rtl/checkers/dmsc_data_array_checker.sv
dv/unit/datapath/tb_data_array.sv
