# The harness holds no state, so the base case at depth 1 already covers every input
# share and every random bit, and the proof is exhaustive without a longer bound.

[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc yices

[script]
read_slang --top keccak_chi_harness igp_pkg.sv igp_keccak_pkg.sv igp_keccak_chi.sv keccak_chi_harness.sv
prep -top keccak_chi_harness

[files]
rtl/pkg/igp_pkg.sv
rtl/keccak/igp_keccak_pkg.sv
rtl/keccak/igp_keccak_chi.sv
formal/keccak_chi/keccak_chi_harness.sv
