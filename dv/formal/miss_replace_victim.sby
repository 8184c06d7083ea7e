[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang scn_pkg.sv scn_miss_replace.sv miss_replace_victim.sv --top miss_replace_victim
prep -top miss_replace_victim

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/miss/scn_miss_replace.sv
miss_replace_victim.sv
