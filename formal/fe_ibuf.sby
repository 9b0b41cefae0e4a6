[tasks]
order8 prv e8
order12 prv e12
trace bmc e8
corners cov e8

[options]
prv: mode prove
prv: depth 2
bmc: mode bmc
bmc: depth 8
cov: mode cover
cov: depth 10

[engines]
smtbmc bitwuzla

[script]
# read_slang turns the static local of the queue's ring-step function, which
# two always blocks call, into one net with two drivers. The Verilog frontend
# gives every call its own copy, so it reads the whole proof, and the checker
# sees the queue's registers through ports connected after flatten.
read_verilog -formal -sv -I . rq_fe_ibuf.v rq_fe_ibuf_order_chk.sv fe_ibuf_harness.sv
e12: chparam -set IBUF_ENTRIES 12 fe_ibuf_harness
hierarchy -top fe_ibuf_harness
proc
flatten
connect -set chk.rq_ibuf_head u_ibuf.rq_ibuf_head_q
connect -set chk.rq_ibuf_tail u_ibuf.rq_ibuf_tail_q
connect -set chk.entry_word u_ibuf.rq_ibuf_word_q
connect -set chk.entry_pc u_ibuf.rq_ibuf_pc_q
connect -set chk.entry_id u_ibuf.rq_ibuf_id_q
connect -set chk.entry_end u_ibuf.rq_ibuf_end_q
connect -set chk.entry_taken u_ibuf.rq_ibuf_taken_q
connect -set chk.entry_target u_ibuf.rq_ibuf_target_q
connect -set chk.entry_fault u_ibuf.rq_ibuf_fault_q
prep -top fe_ibuf_harness
# Check each assertion in its own cycle rather than one cycle late.
async2sync
chformal -assert -early
techmap
opt -fast
setundef -anyseq

[files]
../rtl/fe/rq_fe_ibuf.v
../rtl/fe/rq_fe_defs.vh
rq_fe_ibuf_order_chk.sv
fe_ibuf_harness.sv
