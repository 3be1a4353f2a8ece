rtl/host/dmsc_slice_hash.v
rtl/host/dmsc_request_window.v
rtl/host/dmsc_host_port.v
rtl/host/dmsc_request_router.v
rtl/host/dmsc_channel_xbar.v
rtl/host/dmsc_routed_xbar.v
rtl/host/dmsc_prefetcher.v
