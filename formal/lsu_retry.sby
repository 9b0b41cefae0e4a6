[tasks]
bound prv four
bound2 prv two
bmc chk four
reach cov four

[options]
prv: mode prove
chk: mode bmc
chk: depth 14
cov: mode cover
cov: depth 16

# With full bundles pdr was undecided after 24 minutes, and with bundles of
# two it takes about 17, so make formal runs bmc only.
[engines]
prv: abc scorr; dc2; pdr
chk: abc bmc3
cov: smtbmc bitwuzla

[script]
four: read_slang -I . rq_lsu_slot.v rq_lsu_lq.v rq_lsu_retry_bound_chk.sv lsu_retry_harness.sv --top lsu_retry_harness
two: read_slang -I . rq_lsu_slot.v rq_lsu_lq.v rq_lsu_retry_bound_chk.sv lsu_retry_harness.sv --top lsu_retry_harness -G BUNDLE_SLOTS=2
prep -top lsu_retry_harness
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/lsu/rq_lsu_slot.v
../rtl/lsu/rq_lsu_lq.v
../rtl/lsu/rq_lsu_defs.vh
rq_lsu_retry_bound_chk.sv
lsu_retry_harness.sv
