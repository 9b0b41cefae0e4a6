+incdir+rtl
+incdir+rtl/full
rtl/rq_fl.v
dv/unit/tb_fl.sv
