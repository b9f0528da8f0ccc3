// ============================================================================
// amb_gate_x_tb.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

`include "amb_top_ports.svh"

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
  logic                tck_i = 1'b0;
  logic                tdi_i = 1'b0;
  logic                tdr_select_i = 1'b0;
  logic                capture_dr_i = 1'b0;
  logic                shift_dr_i = 1'b0;
  logic                update_dr_i = 1'b0;
  logic                tap_reset_i = 1'b0;
  logic                ijtag_tck_i = 1'b0;
  logic                ijtag_reset_ni = 1'b1;
  logic                ijtag_select_i = 1'b0;
  logic                ijtag_capture_en_i = 1'b0;
  logic                ijtag_shift_en_i = 1'b0;
  logic                ijtag_update_en_i = 1'b0;
  logic                ijtag_si_i = 1'b0;
  logic                quiesce_ack_i = 1'b0;
  logic                tile_reset_ack_i = 1'b0;
  logic                pwr_grant_i = 1'b0;
  logic [  CHAINS-1:0] scan_out_i = '0;
  logic [CHANNELS-1:0] chan_in_i = '0;
  logic                sm_start_i = 1'b0;
  logic                sm_abort_i = 1'b0;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  wire                tdo_o;
  wire                quiesce_req_o;
  wire                isolate_o;
  wire                test_mode_o;
  wire                tile_reset_req_o;
  wire                pwr_req_o;
  wire [ UNITS_W-1:0] pwr_units_o;
  wire                pwr_active_o;
  wire                scan_en_o;
  wire [  CHAINS-1:0] scan_in_o;
  wire [  CHAINS-1:0] chain_shift_en_o;
  wire [  GROUPS-1:0] capture_en_o;
  wire                chan_in_req_o;
  wire [CHANNELS-1:0] chan_out_o;
  wire                chan_out_valid_o;
  wire                chan_sig_o;
  wire                sm_busy_o;
  wire                sm_done_o;
  wire                sm_pass_o;
  wire                sm_fail_o;
  wire                sm_error_o;
  wire [ INDEX_W-1:0] sm_fail_interval_o;
  wire [SOURCE_W-1:0] sm_source_o;
  wire                ijtag_so_o;
  wire [ TP_CTRL-1:0] tp_ctrl_en_o;
  wire [  TP_OBS-1:0] tp_obs_en_o;
  wire                sm_refused_o;
  wire                irq_o;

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
    .quiesce_ack_i     (quiesce_ack_i),
    .tile_reset_ack_i  (tile_reset_ack_i),
    `AMB_TOP_PORTS
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================

  // The reset value of every output is 0 (rst_ni clears every output)
  task automatic check_outputs(input string when);
    `AMB_GATE_X_PORT("tdo_o", tdo_o);
    `AMB_GATE_X_PORT("quiesce_req_o", quiesce_req_o);
    `AMB_GATE_X_PORT("isolate_o", isolate_o);
    `AMB_GATE_X_PORT("test_mode_o", test_mode_o);
    `AMB_GATE_X_PORT("tile_reset_req_o", tile_reset_req_o);
    `AMB_GATE_X_PORT("pwr_req_o", pwr_req_o);
    `AMB_GATE_X_PORT("pwr_units_o", pwr_units_o);
    `AMB_GATE_X_PORT("pwr_active_o", pwr_active_o);
    `AMB_GATE_X_PORT("scan_en_o", scan_en_o);
    `AMB_GATE_X_PORT("scan_in_o", scan_in_o);
    `AMB_GATE_X_PORT("chain_shift_en_o", chain_shift_en_o);
    `AMB_GATE_X_PORT("capture_en_o", capture_en_o);
    `AMB_GATE_X_PORT("chan_in_req_o", chan_in_req_o);
    `AMB_GATE_X_PORT("chan_out_o", chan_out_o);
    `AMB_GATE_X_PORT("chan_out_valid_o", chan_out_valid_o);
    `AMB_GATE_X_PORT("chan_sig_o", chan_sig_o);
    `AMB_GATE_X_PORT("sm_busy_o", sm_busy_o);
    `AMB_GATE_X_PORT("sm_done_o", sm_done_o);
    `AMB_GATE_X_PORT("sm_pass_o", sm_pass_o);
    `AMB_GATE_X_PORT("sm_fail_o", sm_fail_o);
    `AMB_GATE_X_PORT("sm_error_o", sm_error_o);
    `AMB_GATE_X_PORT("sm_fail_interval_o", sm_fail_interval_o);
    `AMB_GATE_X_PORT("sm_source_o", sm_source_o);
    `AMB_GATE_X_PORT("ijtag_so_o", ijtag_so_o);
    `AMB_GATE_X_PORT("tp_ctrl_en_o", tp_ctrl_en_o);
    `AMB_GATE_X_PORT("tp_obs_en_o", tp_obs_en_o);
    `AMB_GATE_X_PORT("sm_refused_o", sm_refused_o);
    `AMB_GATE_X_PORT("irq_o", irq_o);
  endtask

  function automatic bit outputs_unknown();
    return (^{tdo_o, quiesce_req_o, isolate_o, test_mode_o, tile_reset_req_o, pwr_req_o,
              pwr_units_o, pwr_active_o, scan_en_o, scan_in_o, chain_shift_en_o, capture_en_o,
              chan_in_req_o, chan_out_o, chan_out_valid_o, chan_sig_o, sm_busy_o, sm_done_o,
              sm_pass_o, sm_fail_o, sm_error_o, sm_fail_interval_o, sm_source_o, sm_refused_o,
              irq_o, ijtag_so_o, tp_ctrl_en_o, tp_obs_en_o}) === 1'bx;
  endfunction

endmodule
