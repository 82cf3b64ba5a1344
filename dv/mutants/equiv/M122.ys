# Engine equivalence for mutant M122

# Read the design and the mutated copy side by side
read_slang -DSYNTHESIS --top igp_pka --top igp_pka_mutant rtl/pkg/igp_pkg.sv rtl/common/igp_flop.sv rtl/pka/igp_pka_pkg.sv rtl/pka/igp_pka_rom.sv rtl/pka/igp_pka_add.sv rtl/pka/igp_pka_mul.sv rtl/pka/igp_pka_alu.sv rtl/pka/igp_pka_seq.sv rtl/pka/igp_pka.sv rtl/pka/igp_pka_mutant.sv
proc
memory
opt_clean

# Pair the nets of both copies by name, merge equal structure and prove the rest
equiv_make igp_pka igp_pka_mutant equiv
hierarchy -top equiv
equiv_struct
equiv_simple -seq 2
equiv_induct
equiv_status -assert
