[tasks]
plain
poison
induction

[options]
plain: mode bmc
plain: depth 5
poison: mode bmc
poison: depth 5
induction: mode prove
induction: depth 1

[engines]
plain: abc bmc3
poison: abc bmc3
induction: smtbmc yices

[script]
plain: read_slang scn_pkg.sv scn_miss_bank_if.sv scn_miss_replace.sv scn_queue_rule.sv scn_tag_decode.sv scn_miss_slice.sv miss_ownership.sv --top miss_ownership -D SCN_SETS=16
poison: read_slang scn_pkg.sv scn_miss_bank_if.sv scn_miss_replace.sv scn_queue_rule.sv scn_tag_decode.sv scn_miss_slice.sv miss_ownership.sv --top miss_ownership -D SCN_SETS=16 -G Poison=1
induction: read_slang scn_pkg.sv scn_miss_bank_if.sv scn_miss_replace.sv scn_queue_rule.sv scn_tag_decode.sv scn_miss_slice.sv miss_ownership.sv --top miss_ownership -D SCN_SETS=16 -G Poison=1 -G Induction=1
prep -top miss_ownership
memory_map

[files]
../../rtl/pkg/scn_pkg.sv
../../rtl/if/scn_miss_bank_if.sv
../../rtl/miss/scn_miss_replace.sv
../../rtl/event/scn_queue_rule.sv
../../rtl/bank/scn_tag_decode.sv
../../rtl/miss/scn_miss_slice.sv
miss_ownership.sv
