`verilator_config

// Once the GMD sequencer is built twice, as in the decoder pair, Verilator reports the
// loop index of the constant function square_columns as hiding a loop index of
// igp_gmd. The two indices are in different modules, so the warning is waived here.
lint_off -rule VARHIDDEN -file "*/rtl/rsdec/igp_gf_inv.sv" -lines 22
