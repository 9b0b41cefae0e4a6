[tasks]
bound prv four
bound3 prv three
bound2 prv two
bmc chk four
reach cov four

[options]
prv: mode prove
chk: mode bmc
chk: depth 12
cov: mode cover
cov: depth 10

# With full bundles pdr was undecided after 25 minutes, so make formal runs
# bmc for them and the unbounded proof with bundles of two.
[engines]
prv: abc scorr; dc2; pdr
chk: abc bmc3
cov: smtbmc bitwuzla

[script]
four: read_slang -I . rq_lsu_slot.v rq_lsu_drain.v rq_lsu_fence_bound_chk.sv lsu_fence_harness.sv --top lsu_fence_harness
three: read_slang -I . rq_lsu_slot.v rq_lsu_drain.v rq_lsu_fence_bound_chk.sv lsu_fence_harness.sv --top lsu_fence_harness -G BUNDLE_SLOTS=3
two: read_slang -I . rq_lsu_slot.v rq_lsu_drain.v rq_lsu_fence_bound_chk.sv lsu_fence_harness.sv --top lsu_fence_harness -G BUNDLE_SLOTS=2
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
