[tasks]
queues
scrub

[options]
mode bmc
queues: depth 30
scrub: depth 20

[engines]
abc bmc3

[script]
queues: read_slang scn_pkg.sv scn_xbar_queue.sv scn_xbar_bank_arbiter.sv xbar_progress.sv --top xbar_progress -G Scrub=0
scrub: read_slang scn_pkg.sv scn_xbar_queue.sv scn_xbar_bank_arbiter.sv xbar_progress.sv --top xbar_progress -G Scrub=1 -G ScrubPatience=8
prep -top xbar_progress
memory_map
opt -fast

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/xbar/scn_xbar_queue.sv
../../rtl/xbar/scn_xbar_bank_arbiter.sv
xbar_progress.sv
