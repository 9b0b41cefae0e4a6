[tasks]
avec
pool

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . rq_fl.v rq_fl_cons_chk.sv fl_harness.sv --top fl_harness
prep -top fl_harness
avec: delete c:chk.pool_* c:chk.heads_free c:chk.count_bound c:chk.parts_disjoint c:chk.pick_onehot c:chk.inflight_bound c:chk.cmapped_match c:chk.cmt_held c:chk.avec_outstanding
pool: delete c:chk.avec_match
# Check each assertion in its own cycle rather than one cycle late, so that
# depth 1 is plain induction over the checker's invariants.
async2sync
chformal -assert -early

[files]
../rtl/rq_fl.v
../rtl/rq_defs.vh
rq_fl_cons_chk.sv
fl_harness.sv
