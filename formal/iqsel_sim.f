formal/rq_iqsel_age_chk.sv
formal/iqsel_bind.sv
