// ============================================================================
// amb_top_gate.sv : amb_top shell around the default-build netlist
// ============================================================================

// The netlist module is renamed amb_top_netlist before the build. This shell
// keeps the name, parameters and ports of amb_top, so the testbench and its
// bound checkers see the same module as in RTL simulation.
module amb_top
  import amb_pkg::*;
#(
  parameter int unsigned  CHAINS            = 256,
  parameter int unsigned  MAX_LEN           = 512,
  parameter int unsigned  PRPG_W            = 64,
  parameter int unsigned  MISR_W            = 64,
  parameter int unsigned  GROUPS            = 8,
  parameter int unsigned  CHANNELS          = 8,
  parameter int unsigned  SEEDS             = 64,
  parameter int unsigned  INTERVALS         = 64,
  parameter int unsigned  STORE_WORDS       = 512,
  parameter group_first_t GROUP_FIRST_CHAIN = even_group_first(CHAINS, GROUPS),
  parameter int unsigned  SE_PIPE           = 2,
  parameter int unsigned  PHASES            = 4,
  parameter int unsigned  TP_CTRL           = 16,
  parameter int unsigned  TP_OBS            = 16,
  parameter int unsigned  PWR_LIMIT         = 255
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4 slave
  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [  APB_AW-1:0] paddr_i,
  input  logic [  APB_DW-1:0] pwdata_i,
  input  logic [APB_DW/8-1:0] pstrb_i,
  input  logic [         2:0] pprot_i,
  output logic                pready_o,
  output logic [  APB_DW-1:0] prdata_o,
  output logic                pslverr_o,

  // Test-data register
  input  logic tck_i,
  input  logic tdi_i,
  input  logic tdr_select_i,
  input  logic capture_dr_i,
  input  logic shift_dr_i,
  input  logic update_dr_i,
  input  logic tap_reset_i,
  output logic tdo_o,

  // IEEE 1687 client
  input  logic ijtag_tck_i,
  input  logic ijtag_reset_ni,
  input  logic ijtag_select_i,
  input  logic ijtag_capture_en_i,
  input  logic ijtag_shift_en_i,
  input  logic ijtag_update_en_i,
  input  logic ijtag_si_i,
  output logic ijtag_so_o,

  // Tile
  output logic quiesce_req_o,
  input  logic quiesce_ack_i,
  output logic isolate_o,
  output logic test_mode_o,
  output logic tile_reset_req_o,
  input  logic tile_reset_ack_i,

  // PMU and power scheduler
  output logic                   pwr_req_o,
  input  logic                   pwr_grant_i,
  output logic [PWR_UNITS_W-1:0] pwr_units_o,
  output logic                   pwr_active_o,

  // Scan
  output logic              scan_en_o,
  output logic [CHAINS-1:0] scan_in_o,
  input  logic [CHAINS-1:0] scan_out_i,
  output logic [CHAINS-1:0] chain_shift_en_o,
  output logic [GROUPS-1:0] capture_en_o,

  // Test points
  output logic [TP_CTRL-1:0] tp_ctrl_en_o,
  output logic [ TP_OBS-1:0] tp_obs_en_o,

  // Tester channels
  input  logic [CHANNELS-1:0] chan_in_i,
  output logic                chan_in_req_o,
  output logic [CHANNELS-1:0] chan_out_o,
  output logic                chan_out_valid_o,
  output logic                chan_sig_o,

  // Safety manager
  input  logic               sm_start_i,
  input  logic               sm_abort_i,
  output logic               sm_busy_o,
  output logic               sm_done_o,
  output logic               sm_pass_o,
  output logic               sm_fail_o,
  output logic               sm_error_o,
  output logic [INDEX_W-1:0] sm_fail_interval_o,
  output logic [SOURCE_W-1:0] sm_source_o,
  output logic               sm_refused_o,
  output logic               irq_o
);

  // The netlist is synthesized at the default parameters only
  if (CHAINS != 256 || MAX_LEN != 512 || PRPG_W != 64 || MISR_W != 64 || GROUPS != 8 ||
      CHANNELS != 8 || SEEDS != 64 || INTERVALS != 64 || STORE_WORDS != 512 ||
      GROUP_FIRST_CHAIN != even_group_first(CHAINS, GROUPS) || SE_PIPE != 2 || PHASES != 4 ||
      TP_CTRL != 16 || TP_OBS != 16 || PWR_LIMIT != 255)
  begin : g_bad_build
    $error("the netlist holds the default build only");
  end

  amb_top_netlist u_netlist (.*);

endmodule
