[tasks]
no_command_before_capture
one_command_per_update
closed_segment_one_bit

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_pkg.sv amb_sync.sv amb_tck_edge.sv amb_ijtag.sv amb_ijtag_fv.sv --top amb_ijtag_fv" % task.upper())
--pycode-end--
prep -top amb_ijtag_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_sync.sv
../../rtl/amb_tck_edge.sv
../../rtl/amb_ijtag.sv
amb_ijtag_fv.sv
