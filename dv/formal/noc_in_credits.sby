[options]
mode prove

[engines]
abc pdr

[script]
read_slang scn_pkg.sv scn_noc_fifo.sv scn_noc_in_buffer.sv noc_in_credits.sv --top noc_in_credits
prep -top noc_in_credits

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/noc/scn_noc_fifo.sv
../../rtl/noc/scn_noc_in_buffer.sv
noc_in_credits.sv
