+incdir+rtl
+incdir+rtl/full
rtl/rq_iq.v
rtl/rq_iq_entry.v
rtl/rq_sel.v
rtl/rq_sel_age.v
rtl/rq_iqsel.v
dv/checkers/rq_iq_chk.sv
dv/checkers/rq_sel_chk.sv
dv/unit/tb_iqsel.sv
-f formal/iqsel_sim.f
