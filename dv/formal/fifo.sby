[tasks]
flop_4
flop_3
flop_5
flop_8
ram_4

[options]
mode prove

[engines]
abc pdr

[script]
flop_4: read_slang -G WIDTH=4 -G DEPTH=4 --top fifo_proof fifo.sv queue_reference.sv dmsc_fifo.v dmsc_ram_1r1w.v
flop_3: read_slang -G WIDTH=4 -G DEPTH=3 --top fifo_proof fifo.sv queue_reference.sv dmsc_fifo.v dmsc_ram_1r1w.v
flop_5: read_slang -G WIDTH=4 -G DEPTH=5 --top fifo_proof fifo.sv queue_reference.sv dmsc_fifo.v dmsc_ram_1r1w.v
flop_8: read_slang -G WIDTH=4 -G DEPTH=8 --top fifo_proof fifo.sv queue_reference.sv dmsc_fifo.v dmsc_ram_1r1w.v
ram_4: read_slang -G WIDTH=1025 -G DEPTH=4 --top fifo_proof fifo.sv queue_reference.sv dmsc_fifo.v dmsc_ram_1r1w.v
prep -top fifo_proof

[files]
queue_reference.sv
fifo.sv
../../rtl/common/dmsc_fifo.v
../../rtl/ram/dmsc_ram_1r1w.v
