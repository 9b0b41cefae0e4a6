formal/rq_fl_cons_chk.sv
formal/fl_bind.sv
