dv/checkers/rq_ren_chk.sv
dv/checkers/rq_fl_chk.sv
dv/checkers/rq_bsy_chk.sv
dv/checkers/rq_stq_chk.sv
dv/checkers/rq_rpl_chk.sv
dv/checkers/rq_iq_chk.sv
dv/checkers/rq_sel_chk.sv
dv/checkers/rq_ckpt_chk.sv
