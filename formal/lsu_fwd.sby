[tasks]
search prv small
search32 prv full
corners cov small

[options]
prv: mode prove
prv: depth 3
cov: mode cover
cov: depth 4

[engines]
smtbmc bitwuzla

[script]
small: read_slang -I . rq_lsu_fwd.v rq_lsu_fwd_chk.sv lsu_fwd_harness.sv --top lsu_fwd_harness
full: read_slang -I . rq_lsu_fwd.v rq_lsu_fwd_chk.sv lsu_fwd_harness.sv --top lsu_fwd_harness -G SQ_ENTRIES=32 -G PADDR_W=40
prep -top lsu_fwd_harness
# Check each assertion in its own cycle rather than one cycle late. Depth 3
# takes a load from reset through A, M and W in the base case, so a fault
# shows as a trace from reset and not only as a failed induction step.
async2sync
chformal -assert -early

[files]
../rtl/lsu/rq_lsu_fwd.v
../rtl/lsu/rq_lsu_defs.vh
rq_lsu_fwd_chk.sv
lsu_fwd_harness.sv
