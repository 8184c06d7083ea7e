[options]
mode prove

[engines]
abc pdr

[script]
read_slang scn_pkg.sv scn_noc_out_arbiter.sv noc_out_credits.sv --top noc_out_credits
prep -top noc_out_credits

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/noc/scn_noc_out_arbiter.sv
noc_out_credits.sv
