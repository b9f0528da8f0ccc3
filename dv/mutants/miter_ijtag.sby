# ============================================================================
# miter_ijtag.sby : unbounded equivalence of an amb_ijtag mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_ijtag_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_sync.sv amb_ijtag.sv mutant.sv miter_ijtag.sv --top miter_ijtag
prep -top miter_ijtag

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_sync.sv
amb_ijtag.sv
mutant.sv
miter.svh
miter_ijtag.sv
