# ============================================================================
# miter_sched_regs.sby : unbounded equivalence of an amb_sched_regs mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_sched_regs_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_sched_pkg.sv amb_sched_regs.sv mutant.sv miter_sched_regs.sv --top miter_sched_regs
prep -top miter_sched_regs

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_sched_pkg.sv
amb_sched_regs.sv
mutant.sv
miter.svh
miter_sched_regs.sv
