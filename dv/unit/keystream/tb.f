dv/unit/keystream/tb_igp_keystream.sv
