# ============================================================================
# miter_regs.sby : unbounded equivalence of an amb_regs mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_regs_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_regfile_tp.sv amb_regfile.sv amb_bus_port.sv amb_regs.sv mutant.sv miter_regs.sv --top miter_regs
prep -top miter_regs
# Out-of-range selects give don't-care bits when mapped. Map them here and
# give them the same value in both copies, as write_aiger refuses them.
memory_map
techmap
setundef -zero

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_regs.sv
amb_regfile.sv
amb_regfile_tp.sv
amb_bus_port.sv
mutant.sv
miter_regs.sv
