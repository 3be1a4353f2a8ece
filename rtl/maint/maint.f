rtl/maint/dmsc_maint_walker.v
rtl/maint/dmsc_maint.v
