[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
read_slang scn_pkg.sv scn_bank_fifo.sv bank_fifo_order.sv --top bank_fifo_order
prep -top bank_fifo_order
memory_map
opt -fast

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/bank/scn_bank_fifo.sv
bank_fifo_order.sv
