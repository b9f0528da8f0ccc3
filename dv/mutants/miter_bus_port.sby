# ============================================================================
# miter_bus_port.sby : unbounded equivalence of an amb_bus_port mutant
# ============================================================================
# mutant.sv holds the mutated copy, module amb_bus_port_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS amb_pkg.sv amb_bus_port.sv mutant.sv miter_bus_port.sv --top miter_bus_port
prep -top miter_bus_port

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_bus_port.sv
mutant.sv
miter.svh
miter_bus_port.sv
