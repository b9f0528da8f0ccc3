[tasks]
enables_follow_table
enables_follow_table_p1
enables_follow_table_p4
switch_rule
switch_rule_p4

[options]
mode prove

[engines]
abc pdr

[script]
--pycode-begin--
# A task named <property>_p<n> proves the property at PHASES = n, else at 3
import re
match = re.fullmatch(r"(.*?)(_p([0-9]))?", task)
output("read_slang -DSYNTHESIS -DCHECK_%s -G PHASES=%s amb_pkg.sv amb_tp.sv amb_tp_fv.sv --top amb_tp_fv"
       % (match.group(1).upper(), match.group(3) or "3"))
--pycode-end--
prep -top amb_tp_fv

[files]
../../rtl/amb_assert.svh
../../rtl/amb_pkg.sv
../../rtl/amb_poly_table.svh
../../rtl/amb_tp.sv
amb_tp_fv.sv
