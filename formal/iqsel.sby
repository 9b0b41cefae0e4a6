[tasks]
order
firm
bound

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . rq_iq.v rq_iq_entry.v rq_sel.v rq_sel_age.v rq_iqsel.v rq_iqsel_age_chk.sv iqsel_harness.sv --top iqsel_harness
prep -top iqsel_harness
order: delete c:chk.firm_request c:chk.grant_on_port c:chk.wait_bound c:chk.req_valid c:chk.ahead_bound
firm: delete c:chk.oldest_grant c:chk.wait_bound c:chk.ahead_bound
bound: delete c:chk.grant_on_port
bound: chformal -assert2assume c:chk.oldest_grant c:chk.firm_request c:chk.req_valid
flatten
techmap
opt -fast
setundef -anyseq

[files]
../rtl/rq_iq.v
../rtl/rq_iq_entry.v
../rtl/rq_sel.v
../rtl/rq_sel_age.v
../rtl/rq_iqsel.v
../rtl/rq_defs.vh
rq_iqsel_age_chk.sv
iqsel_harness.sv
