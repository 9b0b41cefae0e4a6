+incdir+rtl
+incdir+rtl/full
rtl/rq_fl.v
dv/checkers/rq_fl_chk.sv
dv/unit/tb_fl.sv
-f formal/fl_sim.f
