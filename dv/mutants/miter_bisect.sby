# ============================================================================
# miter_bisect.sby : unbounded equivalence of an amb_bisect mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_bisect_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_bisect.sv mutant.sv miter_bisect.sv --top miter_bisect
prep -top miter_bisect

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_bisect.sv
mutant.sv
miter.svh
miter_bisect.sv
