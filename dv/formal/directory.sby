[tasks]
pointers_3x2
pointers_4x1
pointers_5x3
vector_4

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
pointers_3x2: read_slang -I . -G HOSTS=3 -G POINTERS=2 --top directory_proof directory.sv dmsc_directory.v dmsc_priority_encode.v dmsc_rotate_encode.v
pointers_4x1: read_slang -I . -G HOSTS=4 -G POINTERS=1 --top directory_proof directory.sv dmsc_directory.v dmsc_priority_encode.v dmsc_rotate_encode.v
pointers_5x3: read_slang -I . -G HOSTS=5 -G POINTERS=3 --top directory_proof directory.sv dmsc_directory.v dmsc_priority_encode.v dmsc_rotate_encode.v
vector_4: read_slang -I . -G HOSTS=4 -G POINTERS=4 --top directory_proof directory.sv dmsc_directory.v dmsc_priority_encode.v dmsc_rotate_encode.v
prep -top directory_proof

[files]
directory.sv
../../rtl/slice/dmsc_directory.v
../../rtl/common/dmsc_priority_encode.v
../../rtl/common/dmsc_rotate_encode.v
../../rtl/dmsc_defs.vh
../../rtl/dmsc_config.vh
