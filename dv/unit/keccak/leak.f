dv/unit/keccak/leak_stats.c
dv/unit/keccak/tb_igp_keccak_leak.sv
