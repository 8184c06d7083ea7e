[tasks]
order
eager

[options]
order: mode prove
order: depth 4
eager: mode bmc
eager: depth 32

[engines]
order: smtbmc yices
eager: abc bmc3

[script]
order: read_slang scn_pkg.sv scn_event_arbiter.sv scn_queue_follow.sv queue_follow_drain.sv --top queue_follow_drain -G Eager=0
eager: read_slang scn_pkg.sv scn_event_arbiter.sv scn_queue_follow.sv queue_follow_drain.sv --top queue_follow_drain -G Eager=1
prep -top queue_follow_drain
memory_map

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/event/scn_event_arbiter.sv
../../rtl/event/scn_queue_follow.sv
queue_follow_drain.sv
