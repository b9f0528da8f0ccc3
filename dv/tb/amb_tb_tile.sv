// ============================================================================
// amb_tb_tile.sv : block under test with its CUT and tile
// ============================================================================

`timescale 1ps / 1ps

`include "amb_top_ports.svh"

module amb_tb_tile
  import amb_pkg::*;
  import amb_tb_pkg::*;
#(
  parameter  int unsigned PWR_LIMIT = amb_tb_pkg::PWR_LIMIT,
  parameter  int unsigned CUT_SEED  = 1,
  localparam int unsigned LANES     = amb_cut_pkg::lanes_for(CHAINS, MAX_LEN),
  localparam int unsigned CUT_FLOPS = amb_cut_pkg::flop_count(LANES)
) (
  input  logic                   clk_i,
  input  logic                   rst_ni,
  amb_apb_if                     apb_bus,

  // Test-data register
  input  logic                   tck_i              = 1'b0,
  input  logic                   tdi_i              = 1'b0,
  input  logic                   tdr_select_i       = 1'b0,
  input  logic                   capture_dr_i       = 1'b0,
  input  logic                   shift_dr_i         = 1'b0,
  input  logic                   update_dr_i        = 1'b0,
  input  logic                   tap_reset_i        = 1'b0,
  output logic                   tdo_o,

  // IEEE 1687 client
  input  logic                   ijtag_tck_i        = 1'b0,
  input  logic                   ijtag_reset_ni,
  input  logic                   ijtag_select_i     = 1'b0,
  input  logic                   ijtag_capture_en_i = 1'b0,
  input  logic                   ijtag_shift_en_i   = 1'b0,
  input  logic                   ijtag_update_en_i  = 1'b0,
  input  logic                   ijtag_si_i         = 1'b0,
  output logic                   ijtag_so_o,

  // Tile handshakes
  output logic                   quiesce_req_o,
  output logic                   quiesce_ack_o,
  output logic                   isolate_o,
  output logic                   test_mode_o,
  output logic                   tile_reset_req_o,
  output logic                   tile_reset_ack_o,

  // Test power
  output logic                   pwr_req_o,
  input  logic                   pwr_grant_i,
  output logic [PWR_UNITS_W-1:0] pwr_units_o,
  output logic                   pwr_active_o,

  // Scan chains
  output logic                   scan_en_o,
  output logic                   se_o,
  output logic [CHAINS-1:0]      scan_in_o,
  output logic [CHAINS-1:0]      cut_scan_out_o,
  input  logic [CHAINS-1:0]      scan_out_i,
  output logic [CHAINS-1:0]      chain_shift_en_o,
  output logic [GROUPS-1:0]      capture_en_o,
  output logic [TP_CTRL-1:0]     tp_ctrl_en_o,
  output logic [TP_OBS-1:0]      tp_obs_en_o,

  // CUT state
  output logic [CHAINS-1:0]      x_out_o,
  output logic [CUT_FLOPS-1:0]   cut_state_o,
  output logic [CUT_FLOPS-1:0]   cut_x_flag_o,
  output logic [TP_OBS-1:0]      cut_obs_state_o,
  output logic [TP_OBS-1:0]      cut_obs_x_flag_o,

  // Tester channels
  input  logic [CHANNELS-1:0]    chan_in_i          = '0,
  output logic                   chan_in_req_o,
  output logic [CHANNELS-1:0]    chan_out_o,
  output logic                   chan_out_valid_o,
  output logic                   chan_sig_o,

  // Safety manager
  input  logic                   sm_start_i         = 1'b0,
  input  logic                   sm_abort_i         = 1'b0,
  output logic                   sm_busy_o,
  output logic                   sm_done_o,
  output logic                   sm_pass_o,
  output logic                   sm_fail_o,
  output logic                   sm_error_o,
  output logic [7:0]             sm_fail_interval_o,
  output logic [SOURCE_W-1:0]    sm_source_o,
  output logic                   sm_refused_o,
  output logic                   irq_o
);

  // ==========================================================================
  // Block under test
  // ==========================================================================

  amb_top #(
    .CHAINS           (CHAINS),
    .MAX_LEN          (MAX_LEN),
    .PRPG_W           (PRPG_W),
    .MISR_W           (MISR_W),
    .GROUPS           (GROUPS),
    .CHANNELS         (CHANNELS),
    .SEEDS            (SEEDS),
    .INTERVALS        (INTERVALS),
    .STORE_WORDS      (STORE_WORDS),
    .GROUP_FIRST_CHAIN(GROUP_FIRST),
    .SE_PIPE          (SE_PIPE),
    .PHASES           (PHASES),
    .TP_CTRL          (TP_CTRL),
    .TP_OBS           (TP_OBS),
    .PWR_LIMIT        (PWR_LIMIT)
  ) dut (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .psel_i            (apb_bus.psel),
    .penable_i         (apb_bus.penable),
    .pwrite_i          (apb_bus.pwrite),
    .paddr_i           (apb_bus.paddr),
    .pwdata_i          (apb_bus.pwdata),
    .pstrb_i           (apb_bus.pstrb),
    .pprot_i           (apb_bus.pprot),
    .pready_o          (apb_bus.pready),
    .prdata_o          (apb_bus.prdata),
    .pslverr_o         (apb_bus.pslverr),
    .quiesce_ack_i     (quiesce_ack_o),
    .tile_reset_ack_i  (tile_reset_ack_o),
    `AMB_TOP_PORTS
  );

  // ==========================================================================
  // CUT
  // ==========================================================================

  // The chains' responses leave on cut_scan_out_o and come back on
  // scan_out_i, so that the parent can insert faults and noise between them
  amb_cut #(
    .CHAINS           (CHAINS),
    .GROUPS           (GROUPS),
    .GROUP_FIRST_CHAIN(GROUP_FIRST),
    .LANES            (LANES),
    .SEED             (CUT_SEED),
    .TP_CTRL          (TP_CTRL),
    .TP_OBS           (TP_OBS)
  ) cut (
    .clk_i           (clk_i),
    .scan_en_i       (se_o),
    .scan_in_i       (scan_in_o),
    .scan_out_o      (cut_scan_out_o),
    .chain_shift_en_i(chain_shift_en_o),
    .capture_en_i    (capture_en_o),
    .tp_ctrl_en_i    (tp_ctrl_en_o),
    .tp_obs_en_i     (tp_obs_en_o),
    .x_out_o         (x_out_o),
    .state_o         (cut_state_o),
    .x_flag_o        (cut_x_flag_o),
    .obs_state_o     (cut_obs_state_o),
    .obs_x_flag_o    (cut_obs_x_flag_o)
  );

  // ==========================================================================
  // Tile handshakes and scan-enable stages
  // ==========================================================================

  // The tile model takes SE_PIPE from the build package
  amb_tile_model tile (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .quiesce_req_i   (quiesce_req_o),
    .quiesce_ack_o   (quiesce_ack_o),
    .isolate_i       (isolate_o),
    .test_mode_i     (test_mode_o),
    .tile_reset_req_i(tile_reset_req_o),
    .tile_reset_ack_o(tile_reset_ack_o),
    .scan_en_i       (scan_en_o),
    .se_o            (se_o)
  );

endmodule
