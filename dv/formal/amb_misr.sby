[tasks]
word_order
no_extra_word
no_lost_word
slice_not_displaced

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_misr.sv amb_misr_fv.sv --top amb_misr_fv" % task.upper())
--pycode-end--
prep -top amb_misr_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_misr.sv
amb_misr_fv.sv
