+incdir+dv/unit/common
dv/unit/prefetcher/tb_prefetcher.sv
dv/unit/prefetcher/tb.sv
