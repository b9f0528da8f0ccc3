# ============================================================================
# miter_mem.sby : unbounded equivalence of an amb_mem mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_mem_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv miter_mem_macro.sv amb_sram_sp.sv amb_mem_arb.sv amb_mem.sv mutant.sv miter_mem.sv --top miter_mem
# The macro model leaves its free_word nets undriven, and they are made
# free before any optimization can fold them
hierarchy -top miter_mem
proc
flatten
setundef -undriven -anyseq
prep -top miter_mem

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_sram_sp.sv
amb_mem_arb.sv
amb_mem.sv
mutant.sv
miter.svh
miter_mem_macro.sv
miter_mem.sv
