+incdir+rtl/fe
rtl/ram/rq_ram_sp.v
rtl/fe/rq_fe_tage_table.v
rtl/fe/rq_fe_tage.v
-f dv/ram/models.f
dv/fe/checkers/rq_fe_tage_chk.sv
dv/fe/tb/rq_fe_pred_pkg.sv
dv/fe/unit/tb_tage.sv
