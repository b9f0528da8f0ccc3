[tasks]
no_overflow
no_underflow
word_order

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_decomp.sv amb_decomp_fv.sv --top amb_decomp_fv" % task.upper())
--pycode-end--
prep -top amb_decomp_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_decomp.sv
amb_decomp_fv.sv
