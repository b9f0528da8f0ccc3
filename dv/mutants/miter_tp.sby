# ============================================================================
# miter_tp.sby : unbounded equivalence of an amb_tp mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_tp_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_tp.sv mutant.sv miter_tp.sv --top miter_tp
prep -top miter_tp

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_tp.sv
mutant.sv
miter.svh
miter_tp.sv
