[tasks]
max_3
max_4

[options]
mode prove

[engines]
abc pdr

[script]
max_3: read_slang -G MAX=3 --top credit_count_proof credit_count.sv dmsc_credit_count.v
max_4: read_slang -G MAX=4 --top credit_count_proof credit_count.sv dmsc_credit_count.v
prep -top credit_count_proof

[files]
credit_count.sv
../../rtl/common/dmsc_credit_count.v
