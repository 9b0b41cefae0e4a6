[tasks]
valid prv
viol prv
valid_bmc valid bmc
viol_bmc viol bmc
viol_cover viol cov

[options]
prv: mode prove
prv: depth 2
bmc: mode bmc
bmc: depth 16
cov: mode cover
cov: depth 10

[engines]
smtbmc bitwuzla

[script]
read_slang -I . rq_lsu_slot.v rq_lsu_lq.v rq_lsu_lq_valid_chk.sv rq_lsu_lq_viol_chk.sv lsu_lq_harness.sv --top lsu_lq_harness
prep -top lsu_lq_harness
valid: delete c:viol_chk.report_* c:viol_chk.record_match
viol: chformal -assert2assume c:valid_chk.*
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
rq_lsu_lq_valid_chk.sv
rq_lsu_lq_viol_chk.sv
lsu_lq_harness.sv
