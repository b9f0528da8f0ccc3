# ============================================================================
# miter_hold.sby : unbounded equivalence of an amb_hold mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_hold_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_hold.sv mutant.sv miter_hold.sv --top miter_hold
prep -top miter_hold

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_hold.sv
mutant.sv
miter.svh
miter_hold.sv
