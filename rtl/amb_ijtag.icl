// ============================================================================
// amb_ijtag.icl : IEEE 1687 description of the amb_ijtag client
// ============================================================================

Module amb_ijtag {

  // ==========================================================================
  // Scan interface
  // ==========================================================================

  ScanInPort    ijtag_si_i;
  ScanOutPort   ijtag_so_o     { Source sib; }
  SelectPort    ijtag_select_i;
  CaptureEnPort ijtag_capture_en_i;
  ShiftEnPort   ijtag_shift_en_i;
  UpdateEnPort  ijtag_update_en_i;
  TCKPort       ijtag_tck_i;
  ResetPort     ijtag_reset_ni { ActivePolarity 0; }

  // ==========================================================================
  // Captured images
  // ==========================================================================

  DataInPort response_i[49:0];
  DataInPort status_i[31:0];

  // ==========================================================================
  // Registers, from ijtag_si_i to ijtag_so_o
  // ==========================================================================

  ScanRegister command[49:0] {
    ScanInSource  ijtag_si_i;
    CaptureSource    response_i[49:0];
    ResetValue       50'b0;
    // A scan that writes no field shifts a read of ID, which has no effect
    DefaultLoadValue 50'b0;
  }

  ScanRegister status[31:0] {
    ScanInSource  command[0];
    CaptureSource status_i[31:0];
  }

  ScanMux sib_path SelectedBy sib {
    1'b0 : ijtag_si_i;
    1'b1 : status[0];
  }

  ScanRegister sib[0:0] {
    ScanInSource  sib_path;
    CaptureSource sib;
    ResetValue    1'b0;
  }

  // ==========================================================================
  // Command fields
  // ==========================================================================

  Alias cmd_data[31:0]    = command[31:0];
  Alias cmd_address[15:0] = command[47:32];
  Alias cmd_write[0:0]    = command[48];
  Alias cmd_error[0:0]    = command[49];

  // ==========================================================================
  // Status fields
  // ==========================================================================

  Alias st_busy[0:0]          = status[0];
  Alias st_done[0:0]          = status[1];
  Alias st_pass[0:0]          = status[2];
  Alias st_fail[0:0]          = status[3];
  Alias st_error[0:0]         = status[4];
  Alias st_result[1:0]        = status[6:5];
  Alias st_fail_valid[0:0]    = status[7];
  Alias st_fail_interval[7:0] = status[15:8];
  Alias st_log_entries[3:0]   = status[19:16];
  Alias st_log_overflow[0:0]  = status[20];
  Alias st_halted[0:0]        = status[21];
  Alias st_paused[0:0]        = status[22];
  Alias st_first_code[7:0]    = status[31:24];
}
