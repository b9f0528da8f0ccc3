// ============================================================================
// amb_top_ports.svh : amb_top connections shared by its benches
// ============================================================================

// Every port of amb_top but the clock, the reset, APB and the two tile
// acknowledges, each to the signal of the same name in the bench
`define AMB_TOP_PORTS \
    .tck_i             (tck_i), \
    .tdi_i             (tdi_i), \
    .tdr_select_i      (tdr_select_i), \
    .capture_dr_i      (capture_dr_i), \
    .shift_dr_i        (shift_dr_i), \
    .update_dr_i       (update_dr_i), \
    .tap_reset_i       (tap_reset_i), \
    .tdo_o             (tdo_o), \
    .ijtag_tck_i       (ijtag_tck_i), \
    .ijtag_reset_ni    (ijtag_reset_ni), \
    .ijtag_select_i    (ijtag_select_i), \
    .ijtag_capture_en_i(ijtag_capture_en_i), \
    .ijtag_shift_en_i  (ijtag_shift_en_i), \
    .ijtag_update_en_i (ijtag_update_en_i), \
    .ijtag_si_i        (ijtag_si_i), \
    .ijtag_so_o        (ijtag_so_o), \
    .quiesce_req_o     (quiesce_req_o), \
    .isolate_o         (isolate_o), \
    .test_mode_o       (test_mode_o), \
    .tile_reset_req_o  (tile_reset_req_o), \
    .pwr_req_o         (pwr_req_o), \
    .pwr_grant_i       (pwr_grant_i), \
    .pwr_units_o       (pwr_units_o), \
    .pwr_active_o      (pwr_active_o), \
    .scan_en_o         (scan_en_o), \
    .scan_in_o         (scan_in_o), \
    .scan_out_i        (scan_out_i), \
    .chain_shift_en_o  (chain_shift_en_o), \
    .capture_en_o      (capture_en_o), \
    .tp_ctrl_en_o      (tp_ctrl_en_o), \
    .tp_obs_en_o       (tp_obs_en_o), \
    .chan_in_i         (chan_in_i), \
    .chan_in_req_o     (chan_in_req_o), \
    .chan_out_o        (chan_out_o), \
    .chan_out_valid_o  (chan_out_valid_o), \
    .chan_sig_o        (chan_sig_o), \
    .sm_start_i        (sm_start_i), \
    .sm_abort_i        (sm_abort_i), \
    .sm_busy_o         (sm_busy_o), \
    .sm_done_o         (sm_done_o), \
    .sm_pass_o         (sm_pass_o), \
    .sm_fail_o         (sm_fail_o), \
    .sm_error_o        (sm_error_o), \
    .sm_fail_interval_o(sm_fail_interval_o), \
    .sm_source_o       (sm_source_o), \
    .sm_refused_o      (sm_refused_o), \
    .irq_o             (irq_o)
