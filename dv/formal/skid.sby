[options]
mode prove

[engines]
abc pdr

[script]
read_slang -G WIDTH=4 --top skid_proof skid.sv queue_reference.sv dmsc_skid.v
prep -top skid_proof

[files]
queue_reference.sv
skid.sv
../../rtl/common/dmsc_skid.v
