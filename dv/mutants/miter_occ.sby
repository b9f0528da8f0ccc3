# ============================================================================
# miter_occ.sby : unbounded equivalence of an amb_occ mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_occ_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_occ.sv mutant.sv miter_occ.sv --top miter_occ
prep -top miter_occ

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_occ.sv
mutant.sv
miter.svh
miter_occ.sv
