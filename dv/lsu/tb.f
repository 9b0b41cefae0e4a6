+incdir+dv/lsu/tb
dv/lsu/tb/rq_lsu_mem_pkg.sv
dv/tb/rq_rv_pkg.sv
dv/lsu/tb/rq_lsu_tb_pkg.sv
dv/lsu/tb/rq_lsu_tb_trace.sv
dv/lsu/tb/rq_lsu_tb_core.sv
dv/lsu/tb/rq_lsu_tb_cache.sv
dv/lsu/tb/rq_lsu_tb_remote.sv
dv/lsu/tb/tb_lsu.sv
dv/lsu/tb/rq_lsu_ref.sv
dv/lsu/cov/rq_lsu_cover_points.sv
