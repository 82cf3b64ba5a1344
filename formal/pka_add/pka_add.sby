# The adders hold no state, so the base case at depth 1 covers every operand and carry
# of each width the engine builds, and the proof is exhaustive without a longer bound.

[tasks]
prove

[options]
prove: mode prove
prove: depth 1

[engines]
smtbmc yices

[script]
read_slang --top pka_add_harness igp_pka_add.sv pka_add_harness.sv
prep -top pka_add_harness

[files]
rtl/pka/igp_pka_add.sv
formal/pka_add/pka_add_harness.sv
