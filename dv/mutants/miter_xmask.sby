# ============================================================================
# miter_xmask.sby : unbounded equivalence of an amb_xmask mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_xmask_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_xor_tree.sv amb_mask_fetch.sv amb_xmask.sv mutant.sv miter_xmask.sv --top miter_xmask
prep -top miter_xmask

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_xmask.sv
amb_xor_tree.sv
amb_mask_fetch.sv
mutant.sv
miter.svh
miter_xmask.sv
