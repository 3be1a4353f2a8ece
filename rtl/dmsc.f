+incdir+rtl
-f rtl/common/common.f
-f rtl/slice/datapath.f
-f rtl/slice/core.f
-f rtl/host/host.f
-f rtl/mem/mem.f
-f rtl/maint/maint.f
-f rtl/regs/regs.f
-f rtl/top/top.f
