[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_vault_sideload.sv sideload_arb_harness.sv --top sideload_arb_harness
prep -top sideload_arb_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/vault/igp_vault_sideload.sv
formal/sideload_arb/sideload_arb_harness.sv
