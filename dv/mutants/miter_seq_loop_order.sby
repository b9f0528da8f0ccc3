# ============================================================================
# miter_seq_loop_order.sby : amb_seq_loop mutant equivalence in sequencer order
# ============================================================================
# mutant.sv holds the mutated copy, module amb_seq_loop_mutant

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G SEQ_ORDER=1 amb_pkg.sv amb_seq_loop.sv mutant.sv miter_seq_loop.sv --top miter_seq_loop
prep -top miter_seq_loop

[files]
amb_pkg.sv
amb_poly_table.svh
amb_assert.svh
amb_seq_loop.sv
mutant.sv
miter.svh
miter_seq_loop.sv
