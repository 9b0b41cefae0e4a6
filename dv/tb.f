+incdir+dv/tb
dv/tb/rq_rv_pkg.sv
dv/tb/rq_tb_pkg.sv
dv/tb/rq_tb_fe.sv
dv/tb/rq_tb_exe.sv
dv/tb/rq_tb_div.sv
dv/tb/rq_tb_load.sv
dv/tb/rq_tb_cmt.sv
dv/tb/rq_tb_ref.sv
dv/tb/rq_tb_chk.sv
dv/tb/tb.sv
-f dv/checkers.f
