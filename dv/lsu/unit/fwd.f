+incdir+rtl/lsu
rtl/lsu/rq_lsu_fwd.v
dv/lsu/unit/tb_fwd.sv
