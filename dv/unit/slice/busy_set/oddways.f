+define+DMSC_BUILD_ODDWAYS
-f rtl/common/common.f
-f rtl/slice/datapath.f
-f rtl/slice/core.f
+incdir+dv/unit/slice
dv/unit/slice/busy_set/tb.sv
