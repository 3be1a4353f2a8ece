[tasks]
small_counts
small_records
small_causes
wide_counts
wide_records
wide_causes

[options]
mode prove
small_counts: depth 8
wide_counts: depth 8

[engines]
small_counts: smtbmc yices
small_records: abc pdr
small_causes: abc pdr
wide_counts: smtbmc yices
wide_records: abc pdr
wide_causes: abc pdr

[script]
small_counts: read_slang -I . -G SLICES=2 -G MEM_PORTS=1 -G HOSTS=2 -G GROUP=1 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
small_records: read_slang -I . -G SLICES=2 -G MEM_PORTS=1 -G HOSTS=2 -G GROUP=2 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
small_causes: read_slang -I . -G SLICES=2 -G MEM_PORTS=1 -G HOSTS=2 -G GROUP=3 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
wide_counts: read_slang -I . -G SLICES=3 -G MEM_PORTS=2 -G HOSTS=3 -G GROUP=1 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
wide_records: read_slang -I . -G SLICES=3 -G MEM_PORTS=2 -G HOSTS=3 -G GROUP=2 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
wide_causes: read_slang -I . -G SLICES=3 -G MEM_PORTS=2 -G HOSTS=3 -G GROUP=3 --top error_log_proof error_log.sv dmsc_error_log.v dmsc_sum_tree.v dmsc_priority_encode.v
prep -top error_log_proof
flatten
opt -full
techmap
opt -fast
setundef -anyseq

[files]
error_log.sv
../../rtl/regs/dmsc_error_log.v
../../rtl/regs/dmsc_sum_tree.v
../../rtl/common/dmsc_priority_encode.v
../../rtl/dmsc_defs.vh
