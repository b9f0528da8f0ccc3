[tasks]
capture_after_settle
capture_after_settle_p2
capture_after_settle_p4
abort_quiet
abort_quiet_p2
abort_quiet_p4
los_launch_edge_p1
los_launch_edge_p2
los_launch_edge_p4
los_settle_p1
los_settle_p2
los_settle_p4

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
# A task named <property>_p<n> proves the property at SE_PIPE = n, else at 0
import re
match = re.fullmatch(r"(.*?)(_p([0-9]))?", task)
output("read_slang -DSYNTHESIS -DCHECK_%s -G SE_PIPE=%s amb_pkg.sv amb_occ.sv amb_occ_fv.sv --top amb_occ_fv"
       % (match.group(1).upper(), match.group(3) or "0"))
--pycode-end--
prep -top amb_occ_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_occ.sv
amb_occ_fv.sv
