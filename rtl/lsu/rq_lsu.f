+incdir+rtl/lsu
rtl/lsu/rq_lsu_slot.v
rtl/lsu/rq_lsu_agu.v
rtl/lsu/rq_lsu_lq.v
rtl/lsu/rq_lsu_sq.v
rtl/lsu/rq_lsu_fwd.v
rtl/lsu/rq_lsu_ld.v
rtl/lsu/rq_lsu_st.v
rtl/lsu/rq_lsu_drain.v
rtl/lsu/rq_lsu.v
