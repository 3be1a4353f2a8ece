[options]
mode cover
depth 12

[engines]
smtbmc yices

[script]
read_slang -I . --top prefetcher_proof prefetcher.sv dmsc_prefetcher.v dmsc_slice_hash.v dmsc_decode.v
prep -top prefetcher_proof

[files]
prefetcher.sv
../../rtl/host/dmsc_prefetcher.v
../../rtl/host/dmsc_slice_hash.v
../../rtl/common/dmsc_decode.v
../../rtl/dmsc_defs.vh
../../rtl/dmsc_config.vh
