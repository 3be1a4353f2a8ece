+incdir+rtl
+incdir+dv/unit/common
-f rtl/common/common.f
-f rtl/checkers/common_checkers.f
rtl/slice/dmsc_directory.v
rtl/slice/dmsc_directory_probe.v
dv/unit/directory/tb_directory.sv
