[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang scn_pkg.sv scn_event_arbiter.sv scn_counter_slots.sv counter_slots_owned.sv --top counter_slots_owned
prep -top counter_slots_owned
memory_map

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/event/scn_event_arbiter.sv
../../rtl/event/scn_counter_slots.sv
counter_slots_owned.sv
