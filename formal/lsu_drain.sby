[tasks]
order kind sq8
order4 kind sq4
trace bmc sq8
meet cov sq8

[options]
kind: mode prove
kind: depth 2
bmc: mode bmc
bmc: depth 8
cov: mode cover
cov: depth 12

[engines]
smtbmc bitwuzla

[script]
sq8: read_slang -I . rq_lsu_slot.v rq_lsu_sq.v rq_lsu_drain.v rq_lsu_drain_order_chk.sv lsu_drain_harness.sv --top lsu_drain_harness
sq4: read_slang -I . rq_lsu_slot.v rq_lsu_sq.v rq_lsu_drain.v rq_lsu_drain_order_chk.sv lsu_drain_harness.sv --top lsu_drain_harness -G SQ_ENTRIES=4
prep -top lsu_drain_harness
flatten
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
# Out-of-range selects leave undefined bits. Free inputs in their place can
# only add behaviour, so a pass holds for every value they may take.
techmap
opt -fast
setundef -anyseq

[files]
../rtl/lsu/rq_lsu_slot.v
../rtl/lsu/rq_lsu_sq.v
../rtl/lsu/rq_lsu_drain.v
../rtl/lsu/rq_lsu_defs.vh
rq_lsu_drain_order_chk.sv
lsu_drain_harness.sv
