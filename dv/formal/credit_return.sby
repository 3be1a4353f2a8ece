[tasks]
credits_3
credits_4

[options]
mode prove

[engines]
abc pdr

[script]
credits_3: read_slang -G CREDITS=3 --top credit_return_proof credit_return.sv dmsc_credit_return.v
credits_4: read_slang -G CREDITS=4 --top credit_return_proof credit_return.sv dmsc_credit_return.v
prep -top credit_return_proof

[files]
credit_return.sv
../../rtl/common/dmsc_credit_return.v
