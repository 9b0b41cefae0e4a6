[tasks]
order4 prv e4
order8 prv e8
trace bmc e4
corners cov e4

[options]
prv: mode prove
prv: depth 2
bmc: mode bmc
bmc: depth 12
cov: mode cover
cov: depth 12

[engines]
smtbmc bitwuzla

[script]
e4: read_slang -I . rq_fe_ftq.v rq_fe_ftq_order_chk.sv fe_ftq_harness.sv --top fe_ftq_harness
e8: read_slang -I . rq_fe_ftq.v rq_fe_ftq_order_chk.sv fe_ftq_harness.sv --top fe_ftq_harness -G FTQ_ENTRIES=8 -G SEQ_W=5
prep -top fe_ftq_harness
flatten
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
techmap
opt -fast
setundef -anyseq

[files]
../rtl/fe/rq_fe_ftq.v
../rtl/fe/rq_fe_defs.vh
rq_fe_ftq_order_chk.sv
fe_ftq_harness.sv
