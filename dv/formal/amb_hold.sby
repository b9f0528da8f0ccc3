[tasks]
shift_within_chains
shift_within_chains_c13
held_count
held_dropped
zero_hold_any_stride

[options]
mode prove
shift_within_chains: depth 12
shift_within_chains_c13: depth 12
held_count: depth 12
held_dropped: depth 12

[engines]
shift_within_chains: smtbmc yices
shift_within_chains_c13: smtbmc yices
held_count: smtbmc yices
held_dropped: smtbmc yices
zero_hold_any_stride: abc pdr

[script]
--pycode-begin--
build = " -G CHAINS=13" if task.endswith("_c13") else ""
check = task[:-len("_c13")] if task.endswith("_c13") else task
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_hold.sv amb_hold_fv.sv --top amb_hold_fv%s" % (check.upper(), build))
--pycode-end--
prep -top amb_hold_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_hold.sv
amb_hold_fv.sv
