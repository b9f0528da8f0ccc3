+incdir+.
amb_pkg.sv
amb_sync.sv
amb_tck_edge.sv
amb_tdr.sv
amb_ijtag.sv
amb_sram_sp.sv
amb_xor_tree.sv
amb_hs4.sv
amb_regfile_tp.sv
amb_regfile.sv
amb_bus_port.sv
amb_regs.sv
amb_status.sv
amb_mem_arb.sv
amb_mem.sv
amb_seq_check.sv
amb_seq_cmd.sv
amb_seq_wait.sv
amb_bisect.sv
amb_seq_report.sv
amb_seq_loop.sv
amb_seq.sv
amb_power.sv
amb_decomp.sv
amb_prpg.sv
amb_shape.sv
amb_hold.sv
amb_tp.sv
amb_occ.sv
amb_mask_fetch.sv
amb_xmask.sv
amb_misr.sv
amb_top.sv
