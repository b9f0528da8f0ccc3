+incdir+.
amb_pkg.sv
amb_sched_pkg.sv
amb_sync.sv
amb_sched_rr.sv
amb_sched_core.sv
amb_sched_regs.sv
amb_sched.sv
