+incdir+rtl/fe
rtl/ram/rq_ram_sp.v
rtl/fe/rq_fe_tage_table.v
rtl/fe/rq_fe_tage.v
rtl/fe/rq_fe_btb.v
rtl/fe/rq_fe_ubtb.v
rtl/fe/rq_fe_ras.v
rtl/fe/rq_fe_ftq.v
rtl/fe/rq_fe_bpu_hash.v
rtl/fe/rq_fe_bpu_train.v
rtl/fe/rq_fe_bpu.v
rtl/fe/rq_fe_ifu_pd.v
rtl/fe/rq_fe_ifu.v
rtl/fe/rq_fe_ibuf.v
rtl/fe/rq_fe.v
