rtl/ram/rq_ram_sp.v
-f dv/ram/models.f
dv/ram/tb_ram_run.sv
dv/ram/tb_ram.sv
