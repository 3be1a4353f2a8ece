rtl/checkers/dmsc_prefetcher_cover.sv
rtl/checkers/dmsc_slice_prefetch_pending_cover.sv
