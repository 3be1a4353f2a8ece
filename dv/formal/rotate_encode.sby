[tasks]
ways_3
ways_4
ways_6
ways_8
ways_16

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
ways_3: read_slang -G N=3 --top rotate_encode_proof rotate_encode.sv dmsc_rotate_encode.v dmsc_priority_encode.v
ways_4: read_slang -G N=4 --top rotate_encode_proof rotate_encode.sv dmsc_rotate_encode.v dmsc_priority_encode.v
ways_6: read_slang -G N=6 --top rotate_encode_proof rotate_encode.sv dmsc_rotate_encode.v dmsc_priority_encode.v
ways_8: read_slang -G N=8 --top rotate_encode_proof rotate_encode.sv dmsc_rotate_encode.v dmsc_priority_encode.v
ways_16: read_slang -G N=16 --top rotate_encode_proof rotate_encode.sv dmsc_rotate_encode.v dmsc_priority_encode.v
prep -top rotate_encode_proof

[files]
rotate_encode.sv
../../rtl/common/dmsc_rotate_encode.v
../../rtl/common/dmsc_priority_encode.v
