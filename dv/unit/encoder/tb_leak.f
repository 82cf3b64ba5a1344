dv/unit/encoder/tb_igp_encoder_leak.sv
