[tasks]
replay
plain

[options]
mode bmc
depth 16

[engines]
abc bmc3

[script]
replay: read_slang scn_pkg.sv scn_xbar_queue.sv xbar_queue_order.sv --top xbar_queue_order -G Replay=1
plain: read_slang scn_pkg.sv scn_xbar_queue.sv xbar_queue_order.sv --top xbar_queue_order -G Replay=0
prep -top xbar_queue_order
memory_map
opt -fast

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/xbar/scn_xbar_queue.sv
xbar_queue_order.sv
