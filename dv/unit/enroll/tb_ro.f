dv/unit/enroll/tb_igp_enroll_ro.sv
