[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -DSYNTHESIS igp_pkg.sv igp_flop.sv igp_vault_sideload.sv igp_vault.sv igp_alert_pwr.sv vault_zeroize_harness.sv --top vault_zeroize_harness
prep -top vault_zeroize_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/common/igp_flop.sv
rtl/vault/igp_vault_sideload.sv
rtl/vault/igp_vault.sv
rtl/alert/igp_alert_pwr.sv
formal/vault_zeroize/vault_zeroize_harness.sv
