+incdir+dv/fe/tb
dv/fe/tb/rq_fe_pred_pkg.sv
dv/fe/tb/rq_fe_tb_pkg.sv
dv/fe/tb/rq_fe_tb_cache.sv
dv/fe/tb/rq_fe_tb_backend.sv
dv/fe/tb/tb_fe.sv
