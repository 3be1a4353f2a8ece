+define+DMSC_BUILD_ODDWAYS
-f rtl/common/common.f
-f rtl/slice/datapath.f
-f rtl/slice/core.f
dv/unit/slice/tb.sv
