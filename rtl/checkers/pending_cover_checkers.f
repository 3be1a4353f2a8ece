rtl/checkers/dmsc_prefetcher_cover.sv
