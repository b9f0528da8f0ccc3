[tasks]
req_held_until_ack
ack_sampled_after_reset

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
front = " -DSYNC_FRONT" if task == "ack_sampled_after_reset" else ""
output("read_slang -DSYNTHESIS -DCHECK_%s%s amb_sync.sv amb_hs4.sv amb_hs4_fv.sv --top amb_hs4_fv"
       % (task.upper(), front))
--pycode-end--
prep -top amb_hs4_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_sync.sv
../../rtl/amb_hs4.sv
amb_hs4_fv.sv
