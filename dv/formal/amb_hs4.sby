[tasks]
req_held_until_ack

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
output("read_slang -DSYNTHESIS -DCHECK_%s amb_hs4.sv amb_hs4_fv.sv --top amb_hs4_fv" % task.upper())
--pycode-end--
prep -top amb_hs4_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_hs4.sv
amb_hs4_fv.sv
