# ============================================================================
# miter_misr.sby : unbounded equivalence of an amb_misr mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_misr_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_misr.sv mutant.sv miter_misr.sv --top miter_misr
prep -top miter_misr
# The dump data select reads past the last signature word when the dump
# offset is out of range, which yosys maps to x. Both copies take zero there.
techmap t:$shiftx
setundef -zero

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_misr.sv
mutant.sv
miter.svh
miter_misr.sv
