rtl/top/dmsc_top.v
