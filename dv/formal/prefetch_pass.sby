[tasks]
pointers_3x2 prove
vector_2 prove
cover_3x2 cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 4

[engines]
smtbmc yices

[script]
read_verilog -sv -formal -I . prefetch_pass.sv dmsc_tag_decide.v dmsc_tag_decide_maint.v dmsc_tag_commit.v dmsc_tag_victim.v dmsc_directory.v dmsc_directory_defer.v dmsc_directory_probe.v dmsc_priority_encode.v dmsc_rotate_encode.v
pointers_3x2: chparam -set HOSTS 3 -set POINTERS 2 prefetch_pass_proof
cover_3x2: chparam -set HOSTS 3 -set POINTERS 2 prefetch_pass_proof
vector_2: chparam -set HOSTS 2 -set POINTERS 2 prefetch_pass_proof
prep -top prefetch_pass_proof

[files]
prefetch_pass.sv
../../rtl/slice/dmsc_tag_decide.v
../../rtl/slice/dmsc_tag_decide_maint.v
../../rtl/slice/dmsc_tag_commit.v
../../rtl/slice/dmsc_tag_victim.v
../../rtl/slice/dmsc_directory.v
../../rtl/slice/dmsc_directory_defer.v
../../rtl/slice/dmsc_directory_probe.v
../../rtl/common/dmsc_priority_encode.v
../../rtl/common/dmsc_rotate_encode.v
slice/dmsc_log_way.vh ../../rtl/slice/dmsc_log_way.vh
slice/dmsc_line_split.vh ../../rtl/slice/dmsc_line_split.vh
../../rtl/dmsc_defs.vh
../../rtl/dmsc_config.vh
