[tasks]
fetch prv fch
fetch_reach cov fch
train prv trn
train_reach cov trn

[options]
prv: mode prove
cov: mode cover
cov: depth 16

[engines]
prv: abc pdr
cov: smtbmc bitwuzla

[script]
fch: read_slang -I . rq_fe_ifu.v rq_fe_ifu_pd.v rq_fe_ibuf.v rq_fe_progress_fetch_chk.sv fe_progress_fetch_harness.sv --top fe_progress_fetch_harness
trn: read_slang -I . rq_fe_bpu.v rq_fe_bpu_hash.v rq_fe_bpu_train.v rq_fe_progress_train_chk.sv fe_progress_train_harness.sv --top fe_progress_train_harness
fch: prep -top fe_progress_fetch_harness
trn: prep -top fe_progress_train_harness
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
flatten
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../rtl/fe/rq_fe_ifu.v
../rtl/fe/rq_fe_ifu_pd.v
../rtl/fe/rq_fe_ibuf.v
../rtl/fe/rq_fe_bpu.v
../rtl/fe/rq_fe_bpu_hash.v
../rtl/fe/rq_fe_bpu_train.v
../rtl/fe/rq_fe_defs.vh
../rtl/fe/rq_fe_hash.vh
rq_fe_progress_fetch_chk.sv
fe_progress_fetch_harness.sv
rq_fe_progress_train_chk.sv
fe_progress_train_harness.sv
