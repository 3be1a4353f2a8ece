+define+DMSC_BUILD_ODDWAYS
-f rtl/common/common.f
-f rtl/slice/datapath.f
-f rtl/slice/core.f
+incdir+dv/unit/slice
+define+DMSC_DIRECTED_REMOVAL
dv/unit/slice/directed/tb.sv
