+incdir+rtl/fe
rtl/ram/rq_ram_sp.v
rtl/fe/rq_fe_btb.v
-f dv/ram/models.f
dv/fe/checkers/rq_fe_btb_chk.sv
dv/fe/tb/rq_fe_pred_pkg.sv
dv/fe/unit/tb_btb.sv
