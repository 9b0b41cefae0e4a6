[tasks]
avec
pool
pool_bmc

[options]
avec: mode prove
pool: mode prove
pool_bmc: mode bmc
pool_bmc: depth 7

[engines]
avec: abc pdr
pool: abc pdr
pool_bmc: smtbmc yices

[script]
read_slang -I . rq_fl.v rq_fl_cons_chk.sv fl_harness.sv --top fl_harness
prep -top fl_harness
avec: delete c:chk.pool_* c:chk.heads_free c:chk.count_bound
pool: delete c:chk.avec_match
pool_bmc: delete c:chk.avec_match

[files]
../rtl/rq_fl.v
../rtl/rq_defs.vh
rq_fl_cons_chk.sv
fl_harness.sv
