[tasks]
ideal prv narrow
ideal_wide prv wide
reach cov wide

[options]
prv: mode prove
prv: depth 2
cov: mode cover
cov: depth 12

# The comparison alone is not inductive. abc pdr had not decided it after 14
# minutes and abc bmc3 needed minutes a step beyond 8 steps, so the walk
# invariants of rq_fe_ras_repair_chk are proved with it by k-induction.
[engines]
prv: smtbmc bitwuzla
cov: smtbmc bitwuzla

[script]
narrow: read_slang -I . rq_fe_ras.v rq_fe_ras_ideal_chk.sv rq_fe_ras_repair_chk.sv fe_ras_harness.sv --top fe_ras_harness -G PC_W=3
wide: read_slang -I . rq_fe_ras.v rq_fe_ras_ideal_chk.sv rq_fe_ras_repair_chk.sv fe_ras_harness.sv --top fe_ras_harness -G PC_W=5
prep -top fe_ras_harness
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/fe/rq_fe_ras.v
../rtl/fe/rq_fe_defs.vh
rq_fe_ras_ideal_chk.sv
rq_fe_ras_repair_chk.sv
rq_fe_ras_levels.vh
fe_ras_harness.sv
