[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang scn_pkg.sv scn_queue_rule.sv queue_parked_reads.sv --top queue_parked_reads
prep -top queue_parked_reads

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/event/scn_queue_rule.sv
queue_parked_reads.sv
