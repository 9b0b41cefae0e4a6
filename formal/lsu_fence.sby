[tasks]
bound prv
bmc chk
reach cov

[options]
prv: mode prove
chk: mode bmc
chk: depth 12
cov: mode cover
cov: depth 10

# The unbounded task has not closed in 25 minutes, so make formal runs the
# bounded one.
[engines]
prv: abc scorr; dc2; pdr
chk: abc bmc3
cov: smtbmc bitwuzla

[script]
read_slang -I . rq_lsu_slot.v rq_lsu_drain.v rq_lsu_fence_bound_chk.sv lsu_fence_harness.sv --top lsu_fence_harness
prep -top lsu_fence_harness
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/lsu/rq_lsu_slot.v
../rtl/lsu/rq_lsu_drain.v
../rtl/lsu/rq_lsu_defs.vh
rq_lsu_fence_bound_chk.sv
lsu_fence_harness.sv
