[tasks]
shift_within_chains
held_count
held_dropped
zero_hold_any_stride

[options]
mode prove
shift_within_chains: depth 12

[engines]
shift_within_chains: smtbmc yices
held_count: abc pdr
held_dropped: abc pdr
zero_hold_any_stride: abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_hold.sv amb_hold_fv.sv --top amb_hold_fv" % task.upper())
--pycode-end--
prep -top amb_hold_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_hold.sv
amb_hold_fv.sv
