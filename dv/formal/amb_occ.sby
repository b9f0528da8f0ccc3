[tasks]
capture_after_settle
abort_quiet

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_occ.sv amb_occ_fv.sv --top amb_occ_fv" % task.upper())
--pycode-end--
prep -top amb_occ_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_occ.sv
amb_occ_fv.sv
