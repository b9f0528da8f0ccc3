[tasks]
one_grant
apb_wait_bound

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_mem_arb.sv amb_mem_arb_fv.sv --top amb_mem_arb_fv" % task.upper())
--pycode-end--
prep -top amb_mem_arb_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_mem_arb.sv
amb_mem_arb_fv.sv
