// ============================================================================
// amb_gate_x_tb.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module amb_gate_x_tb;

  localparam int    PERIOD = 3125;
  localparam int    CHECKS = 32;
  localparam string TEST   = "gate_x";

  `include "amb_gate_x.svh"

  // Port widths of the build, read from the netlist as in the include
  localparam int CHAINS   = $bits(dut.scan_in_o);
  localparam int GROUPS   = $bits(dut.capture_en_o);
  localparam int CHANNELS = $bits(dut.chan_out_o);
  localparam int TP_CTRL  = $bits(dut.tp_ctrl_en_o);
  localparam int TP_OBS   = $bits(dut.tp_obs_en_o);
  localparam int UNITS_W  = $bits(dut.pwr_units_o);
  localparam int INDEX_W  = $bits(dut.sm_fail_interval_o);
  localparam int SOURCE_W = $bits(dut.sm_source_o);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // The other inputs idle at known values as well
  logic                tck = 1'b0;
  logic                tdi = 1'b0;
  logic                tdr_select = 1'b0;
  logic                capture_dr = 1'b0;
  logic                shift_dr = 1'b0;
  logic                update_dr = 1'b0;
  logic                tap_reset = 1'b0;
  logic                ijtag_tck = 1'b0;
  logic                ijtag_reset_n = 1'b1;
  logic                ijtag_select = 1'b0;
  logic                ijtag_capture_en = 1'b0;
  logic                ijtag_shift_en = 1'b0;
  logic                ijtag_update_en = 1'b0;
  logic                ijtag_si = 1'b0;
  logic                quiesce_ack = 1'b0;
  logic                tile_reset_ack = 1'b0;
  logic                pwr_grant = 1'b0;
  logic [  CHAINS-1:0] scan_out = '0;
  logic [CHANNELS-1:0] chan_in = '0;
  logic                sm_start = 1'b0;
  logic                sm_abort = 1'b0;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  wire                tdo;
  wire                quiesce_req;
  wire                isolate;
  wire                test_mode;
  wire                tile_reset_req;
  wire                pwr_req;
  wire [ UNITS_W-1:0] pwr_units;
  wire                pwr_active;
  wire                scan_en;
  wire [  CHAINS-1:0] scan_in;
  wire [  CHAINS-1:0] chain_shift_en;
  wire [  GROUPS-1:0] capture_en;
  wire                chan_in_req;
  wire [CHANNELS-1:0] chan_out;
  wire                chan_out_valid;
  wire                chan_sig;
  wire                sm_busy;
  wire                sm_done;
  wire                sm_pass;
  wire                sm_fail;
  wire                sm_error;
  wire [ INDEX_W-1:0] sm_fail_interval;
  wire [SOURCE_W-1:0] sm_source;
  wire                ijtag_so;
  wire [ TP_CTRL-1:0] tp_ctrl_en;
  wire [  TP_OBS-1:0] tp_obs_en;
  wire                sm_refused;
  wire                irq;

  amb_top dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .psel_i            (psel),
    .penable_i         (penable),
    .pwrite_i          (pwrite),
    .paddr_i           (paddr),
    .pwdata_i          (pwdata),
    .pstrb_i           (pstrb),
    .pprot_i           (pprot),
    .pready_o          (pready),
    .prdata_o          (prdata),
    .pslverr_o         (pslverr),
    .tck_i             (tck),
    .tdi_i             (tdi),
    .tdr_select_i      (tdr_select),
    .capture_dr_i      (capture_dr),
    .shift_dr_i        (shift_dr),
    .update_dr_i       (update_dr),
    .tap_reset_i       (tap_reset),
    .ijtag_tck_i       (ijtag_tck),
    .ijtag_reset_ni    (ijtag_reset_n),
    .ijtag_select_i    (ijtag_select),
    .ijtag_capture_en_i(ijtag_capture_en),
    .ijtag_shift_en_i  (ijtag_shift_en),
    .ijtag_update_en_i (ijtag_update_en),
    .ijtag_si_i        (ijtag_si),
    .ijtag_so_o        (ijtag_so),
    .tdo_o             (tdo),
    .quiesce_req_o     (quiesce_req),
    .quiesce_ack_i     (quiesce_ack),
    .isolate_o         (isolate),
    .test_mode_o       (test_mode),
    .tile_reset_req_o  (tile_reset_req),
    .tile_reset_ack_i  (tile_reset_ack),
    .pwr_req_o         (pwr_req),
    .pwr_grant_i       (pwr_grant),
    .pwr_units_o       (pwr_units),
    .pwr_active_o      (pwr_active),
    .scan_en_o         (scan_en),
    .scan_in_o         (scan_in),
    .scan_out_i        (scan_out),
    .chain_shift_en_o  (chain_shift_en),
    .capture_en_o      (capture_en),
    .tp_ctrl_en_o      (tp_ctrl_en),
    .tp_obs_en_o       (tp_obs_en),
    .chan_in_i         (chan_in),
    .chan_in_req_o     (chan_in_req),
    .chan_out_o        (chan_out),
    .chan_out_valid_o  (chan_out_valid),
    .chan_sig_o        (chan_sig),
    .sm_start_i        (sm_start),
    .sm_abort_i        (sm_abort),
    .sm_busy_o         (sm_busy),
    .sm_done_o         (sm_done),
    .sm_pass_o         (sm_pass),
    .sm_fail_o         (sm_fail),
    .sm_error_o        (sm_error),
    .sm_fail_interval_o(sm_fail_interval),
    .sm_source_o       (sm_source),
    .sm_refused_o      (sm_refused),
    .irq_o             (irq)
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================

  // The reset value of every output is 0 (rst_ni clears every output)
  task automatic check_outputs(input string when);
    `AMB_GATE_X_PORT("tdo_o", tdo);
    `AMB_GATE_X_PORT("quiesce_req_o", quiesce_req);
    `AMB_GATE_X_PORT("isolate_o", isolate);
    `AMB_GATE_X_PORT("test_mode_o", test_mode);
    `AMB_GATE_X_PORT("tile_reset_req_o", tile_reset_req);
    `AMB_GATE_X_PORT("pwr_req_o", pwr_req);
    `AMB_GATE_X_PORT("pwr_units_o", pwr_units);
    `AMB_GATE_X_PORT("pwr_active_o", pwr_active);
    `AMB_GATE_X_PORT("scan_en_o", scan_en);
    `AMB_GATE_X_PORT("scan_in_o", scan_in);
    `AMB_GATE_X_PORT("chain_shift_en_o", chain_shift_en);
    `AMB_GATE_X_PORT("capture_en_o", capture_en);
    `AMB_GATE_X_PORT("chan_in_req_o", chan_in_req);
    `AMB_GATE_X_PORT("chan_out_o", chan_out);
    `AMB_GATE_X_PORT("chan_out_valid_o", chan_out_valid);
    `AMB_GATE_X_PORT("chan_sig_o", chan_sig);
    `AMB_GATE_X_PORT("sm_busy_o", sm_busy);
    `AMB_GATE_X_PORT("sm_done_o", sm_done);
    `AMB_GATE_X_PORT("sm_pass_o", sm_pass);
    `AMB_GATE_X_PORT("sm_fail_o", sm_fail);
    `AMB_GATE_X_PORT("sm_error_o", sm_error);
    `AMB_GATE_X_PORT("sm_fail_interval_o", sm_fail_interval);
    `AMB_GATE_X_PORT("sm_source_o", sm_source);
    `AMB_GATE_X_PORT("ijtag_so_o", ijtag_so);
    `AMB_GATE_X_PORT("tp_ctrl_en_o", tp_ctrl_en);
    `AMB_GATE_X_PORT("tp_obs_en_o", tp_obs_en);
    `AMB_GATE_X_PORT("sm_refused_o", sm_refused);
    `AMB_GATE_X_PORT("irq_o", irq);
  endtask

  function automatic bit outputs_unknown();
    return (^{tdo, quiesce_req, isolate, test_mode, tile_reset_req, pwr_req, pwr_units, pwr_active,
              scan_en, scan_in, chain_shift_en, capture_en, chan_in_req, chan_out, chan_out_valid,
              chan_sig, sm_busy, sm_done, sm_pass, sm_fail, sm_error, sm_fail_interval, sm_source,
              sm_refused, irq, ijtag_so, tp_ctrl_en, tp_obs_en}) === 1'bx;
  endfunction

endmodule
