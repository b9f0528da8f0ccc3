// ============================================================================
// amb_gate_x_tb.sv : netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module amb_gate_x_tb;

  localparam int CHAINS   = 256;
  localparam int GROUPS   = 8;
  localparam int CHANNELS = 8;
  localparam int PERIOD   = 3125;
  localparam int CHECKS   = 32;

  // ==========================================================================
  // Clock and inputs
  // ==========================================================================

  logic clk = 1'b0;
  logic run_clock = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #(PERIOD / 2);
    if (run_clock) clk = ~clk;
  end

  // Every input idles at a known value, as the SoC holds it during reset
  logic                psel = 1'b0;
  logic                penable = 1'b0;
  logic                pwrite = 1'b0;
  logic [        15:0] paddr = '0;
  logic [        31:0] pwdata = '0;
  logic [         3:0] pstrb = '0;
  logic [         2:0] pprot = '0;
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

  wire                pready;
  wire [        31:0] prdata;
  wire                pslverr;
  wire                tdo;
  wire                quiesce_req;
  wire                isolate;
  wire                test_mode;
  wire                tile_reset_req;
  wire                pwr_req;
  wire [         7:0] pwr_units;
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
  wire [         7:0] sm_fail_interval;
  wire [         2:0] sm_source;
  wire                ijtag_so;
  wire [        15:0] tp_ctrl_en;
  wire [        15:0] tp_obs_en;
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
  int errors = 0;
  int unknown_at_start = 0;

  task automatic check_port(input string name, input logic [CHAINS-1:0] value, input int width,
                            input string when);
    logic [CHAINS-1:0] mask = (width == CHAINS) ? '1 : ((CHAINS'(1) << width) - 1);
    if ((^(value & mask)) === 1'bx) begin
      errors++;
      if (errors <= 40) $display("FAIL %s unknown %s: %b", name, when, value & mask);
    end else if ((value & mask) != '0) begin
      errors++;
      if (errors <= 40) $display("FAIL %s %s: %h, reset value 0", name, when, value & mask);
    end
  endtask

  task automatic check_outputs(input string when);
    check_port("pready_o", pready, 1, when);
    check_port("prdata_o", prdata, 32, when);
    check_port("pslverr_o", pslverr, 1, when);
    check_port("tdo_o", tdo, 1, when);
    check_port("quiesce_req_o", quiesce_req, 1, when);
    check_port("isolate_o", isolate, 1, when);
    check_port("test_mode_o", test_mode, 1, when);
    check_port("tile_reset_req_o", tile_reset_req, 1, when);
    check_port("pwr_req_o", pwr_req, 1, when);
    check_port("pwr_units_o", pwr_units, 8, when);
    check_port("pwr_active_o", pwr_active, 1, when);
    check_port("scan_en_o", scan_en, 1, when);
    check_port("scan_in_o", scan_in, CHAINS, when);
    check_port("chain_shift_en_o", chain_shift_en, CHAINS, when);
    check_port("capture_en_o", capture_en, GROUPS, when);
    check_port("chan_in_req_o", chan_in_req, 1, when);
    check_port("chan_out_o", chan_out, CHANNELS, when);
    check_port("chan_out_valid_o", chan_out_valid, 1, when);
    check_port("chan_sig_o", chan_sig, 1, when);
    check_port("sm_busy_o", sm_busy, 1, when);
    check_port("sm_done_o", sm_done, 1, when);
    check_port("sm_pass_o", sm_pass, 1, when);
    check_port("sm_fail_o", sm_fail, 1, when);
    check_port("sm_error_o", sm_error, 1, when);
    check_port("sm_fail_interval_o", sm_fail_interval, 8, when);
    check_port("sm_source_o", sm_source, 3, when);
    check_port("ijtag_so_o", ijtag_so, 1, when);
    check_port("tp_ctrl_en_o", tp_ctrl_en, 16, when);
    check_port("tp_obs_en_o", tp_obs_en, 16, when);
    check_port("sm_refused_o", sm_refused, 1, when);
    check_port("irq_o", irq, 1, when);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A run whose flops do not start unknown proves nothing, so it fails
  initial begin
    #(PERIOD / 4);
    unknown_at_start = (^{pready, prdata, pslverr, tdo, quiesce_req, isolate, test_mode,
                          tile_reset_req, pwr_req, pwr_units, pwr_active, scan_en, scan_in,
                          chain_shift_en, capture_en, chan_in_req, chan_out, chan_out_valid,
                          chan_sig, sm_busy, sm_done, sm_pass, sm_fail, sm_error, sm_fail_interval,
                          sm_source, sm_refused, irq, ijtag_so, tp_ctrl_en, tp_obs_en}) === 1'bx;
    if (!unknown_at_start) begin
      errors++;
      $display("FAIL outputs known before reset, so the flops did not start unknown");
    end

    rst_n = 1'b0;
    #(PERIOD / 4);
    run_clock = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_outputs("in reset");

    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECKS; cycle++) begin
      @(negedge clk);
      check_outputs($sformatf("%0d cycles after reset", cycle));
    end

    if (errors == 0) $display("PASS gate_x: every output known and 0 for %0d cycles after reset",
                              CHECKS);
    else $display("FAIL gate_x: %0d output errors", errors);
    $finish;
  end

endmodule
