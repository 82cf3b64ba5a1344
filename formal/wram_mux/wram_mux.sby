[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_wram.sv wram_ram_stub.sv wram_mux_harness.sv --top wram_mux_harness
prep -top wram_mux_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/common/igp_wram.sv
formal/wram_mux/wram_ram_stub.sv
formal/wram_mux/wram_mux_harness.sv
