dv/fe/checkers/rq_fe_tage_chk.sv
dv/fe/checkers/rq_fe_btb_chk.sv
dv/fe/checkers/rq_fe_ubtb_chk.sv
dv/fe/checkers/rq_fe_ras_chk.sv
dv/fe/checkers/rq_fe_ftq_chk.sv
dv/fe/checkers/rq_fe_ifu_chk.sv
dv/fe/checkers/rq_fe_ibuf_chk.sv
dv/fe/checkers/rq_fe_bpu_chk.sv
dv/fe/checkers/rq_fe_hist_chk.sv
dv/fe/checkers/rq_fe_pred_chk.sv
dv/fe/checkers/rq_fe_progress_chk.sv
dv/fe/cov/rq_fe_cover_points.sv
