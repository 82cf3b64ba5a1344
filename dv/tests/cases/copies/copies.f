dv/tests/cases/copies/igp_copy_unit.sv
dv/tests/cases/copies/igp_copy_pair.sv
