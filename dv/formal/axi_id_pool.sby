[tasks]
count_4
count_3

[options]
mode prove

[engines]
abc pdr

[script]
count_4: read_slang -G COUNT=4 --top axi_id_pool_proof axi_id_pool.sv dmsc_axi_id_pool.v dmsc_fifo.v dmsc_ram_1r1w.v
count_3: read_slang -G COUNT=3 --top axi_id_pool_proof axi_id_pool.sv dmsc_axi_id_pool.v dmsc_fifo.v dmsc_ram_1r1w.v
prep -top axi_id_pool_proof

[files]
axi_id_pool.sv
../../rtl/mem/dmsc_axi_id_pool.v
../../rtl/common/dmsc_fifo.v
../../rtl/ram/dmsc_ram_1r1w.v
