[tasks]
dropped_chain_unseen

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_xor_tree.sv amb_mask_fetch.sv amb_xmask.sv amb_xmask_fv.sv --top amb_xmask_fv" % task.upper())
--pycode-end--
prep -top amb_xmask_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_xor_tree.sv
../../rtl/amb_mask_fetch.sv
../../rtl/amb_xmask.sv
amb_xmask_fv.sv
