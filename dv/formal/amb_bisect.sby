[tasks]
replay_limit
answer_in_interval
answer_edge
bounds_narrow

[options]
mode prove
answer_in_interval: depth 10
answer_edge: depth 6

[engines]
replay_limit: abc pdr
answer_in_interval: smtbmc yices
answer_edge: smtbmc yices
bounds_narrow: abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_bisect.sv amb_bisect_fv.sv --top amb_bisect_fv" % task.upper())
--pycode-end--
prep -top amb_bisect_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_bisect.sv
amb_bisect_fv.sv
