[tasks]
grant_within_limit
no_lost_grant
no_early_grant
one_grant
no_stale_grant

[options]
mode prove
depth 12

[engines]
grant_within_limit: smtbmc yices
no_lost_grant: smtbmc yices
no_early_grant: abc pdr
one_grant: abc pdr
no_stale_grant: abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_sched_pkg.sv amb_sync.sv amb_sched_rr.sv amb_sched_core.sv amb_sched_regs.sv amb_sched.sv amb_sched_fv.sv --top amb_sched_fv" % task.upper())
--pycode-end--
prep -top amb_sched_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_sched_pkg.sv
../../rtl/amb_sync.sv
../../rtl/amb_sched_rr.sv
../../rtl/amb_sched_core.sv
../../rtl/amb_sched_regs.sv
../../rtl/amb_sched.sv
amb_sched_fv.sv
