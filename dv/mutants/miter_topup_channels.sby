# ============================================================================
# miter_topup_channels.sby : equivalence of a topup_channels mutant
# ============================================================================
# mutant.sv holds the mutated package, named amb_pkg_mutant

[options]
mode prove

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS amb_pkg.sv mutant.sv miter_topup_channels.sv --top miter_topup_channels
prep -top miter_topup_channels

[files]
amb_pkg.sv
amb_poly_table.svh
mutant.sv
miter_topup_channels.sv
