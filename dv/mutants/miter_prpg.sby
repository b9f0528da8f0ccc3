# ============================================================================
# miter_prpg.sby : unbounded equivalence of an amb_prpg mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_prpg_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_prpg.sv mutant.sv miter_prpg.sv --top miter_prpg
prep -top miter_prpg

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_prpg.sv
mutant.sv
miter.svh
miter_prpg.sv
