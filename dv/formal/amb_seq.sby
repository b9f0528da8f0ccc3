[tasks]
abort_to_idle
req_held_until_ack
no_hold_after_close
refusal_quiet
no_shift_before_load

[options]
mode prove
abort_to_idle: depth 8

[engines]
abort_to_idle: smtbmc yices
req_held_until_ack: abc pdr
no_hold_after_close: abc pdr
refusal_quiet: abc pdr
no_shift_before_load: abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_hs4.sv amb_seq_cmd.sv amb_seq_wait.sv amb_seq_check.sv amb_bisect.sv amb_seq_report.sv amb_seq_loop.sv amb_seq.sv amb_seq_fv.sv --top amb_seq_fv" % task.upper())
--pycode-end--
prep -top amb_seq_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_hs4.sv
../../rtl/amb_seq_cmd.sv
../../rtl/amb_bisect.sv
../../rtl/amb_seq_wait.sv
../../rtl/amb_seq_check.sv
../../rtl/amb_seq_report.sv
../../rtl/amb_seq_loop.sv
../../rtl/amb_seq.sv
amb_seq_fv.sv
