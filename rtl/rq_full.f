+incdir+rtl
+incdir+rtl/full
rtl/rq_ren.v
rtl/rq_fl.v
rtl/rq_bsy.v
rtl/rq_stq.v
rtl/rq_iq.v
rtl/rq_sel.v
rtl/rq_rpl.v
rtl/rq_stq_pick.v
rtl/rq_iq_entry.v
rtl/rq_sel_age.v
rtl/rq_iqsel.v
rtl/rq_top.v
