[tasks]
order ord full
firm frm full
bound bnd full kind
order_split ord split
firm_split frm split
tight cov full
bound_cover bnd full cov

[options]
~cov: mode prove
cov: mode cover
kind: depth 2
cov: depth 12
cov: vcd_sim on

[engines]
ord: abc pdr
frm: abc pdr
kind: smtbmc bitwuzla
cov: smtbmc bitwuzla

[script]
full: read_slang -I . rq_iq.v rq_iq_entry.v rq_sel.v rq_sel_age.v rq_iqsel.v rq_iqsel_age_chk.sv iqsel_harness.sv --top iqsel_harness
split: read_slang -I . rq_iq.v rq_iq_entry.v rq_sel.v rq_sel_age.v rq_iqsel.v rq_iqsel_age_chk.sv iqsel_harness.sv --top iqsel_harness -G SPLIT=1
ord: delete c:chk.firm_request c:chk.grant_on_port c:chk.req_valid c:chk.quiet_unblocked c:chk.age_order c:chk.wait_ahead c:chk.wait_bound
frm: delete c:chk.oldest_grant c:chk.age_order c:chk.wait_ahead c:chk.wait_bound
~cov: delete c:chk.longest_wait
bnd: delete c:chk.firm_request c:chk.grant_on_port
bnd: chformal -assert2assume c:chk.oldest_grant c:chk.req_valid c:chk.quiet_unblocked
bnd: cutpoint w:rq_iq_req w:rq_sel_take w:rq_iq_block w:rq_iq_free_vec
prep -top iqsel_harness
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
