# ============================================================================
# miter_seq_loop.sby : unbounded equivalence of an amb_seq_loop mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_seq_loop_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_seq_loop.sv mutant.sv miter_seq_loop.sv --top miter_seq_loop
prep -top miter_seq_loop

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_seq_loop.sv
mutant.sv
miter.svh
miter_seq_loop.sv
