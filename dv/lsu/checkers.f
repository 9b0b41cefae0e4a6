dv/lsu/checkers/rq_lsu_ld_chk.sv
dv/lsu/checkers/rq_lsu_st_chk.sv
dv/lsu/checkers/rq_lsu_drain_chk.sv
dv/lsu/checkers/rq_lsu_sq_chk.sv
dv/lsu/checkers/rq_lsu_lq_chk.sv
formal/rq_lsu_fwd_chk.sv formal/lsu_fwd_bind.sv
formal/rq_lsu_lq_valid_chk.sv dv/lsu/checkers/rq_lsu_lq_valid_chk.sv
formal/rq_lsu_lq_viol_chk.sv dv/lsu/checkers/rq_lsu_lq_viol_chk.sv
formal/rq_lsu_drain_order_chk.sv dv/lsu/checkers/rq_lsu_drain_order_chk.sv
dv/lsu/checkers/rq_lsu_retry_bound_chk.sv
dv/lsu/checkers/rq_lsu_fence_bound_chk.sv
