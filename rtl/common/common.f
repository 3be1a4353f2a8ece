+incdir+rtl
rtl/common/dmsc_fifo.v
rtl/common/dmsc_rr_arbiter.v
rtl/common/dmsc_priority_encode.v
rtl/common/dmsc_rotate_encode.v
rtl/common/dmsc_onehot_encode.v
rtl/common/dmsc_decode.v
rtl/common/dmsc_secded_encode.v
rtl/common/dmsc_secded_decode.v
rtl/common/dmsc_credit_return.v
rtl/common/dmsc_credit_count.v
rtl/common/dmsc_skid.v
rtl/ram/dmsc_ram_sp.v
rtl/ram/dmsc_ram_1r1w.v
