// ============================================================================
// amb_sched_gate_x_tb.sv : scheduler netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module amb_sched_gate_x_tb;

  localparam int TILES  = 32;
  localparam int PERIOD = 3125;
  localparam int CHECKS = 48;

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
  logic                  psel = 1'b0;
  logic                  penable = 1'b0;
  logic                  pwrite = 1'b0;
  logic [          11:0] paddr = '0;
  logic [          31:0] pwdata = '0;
  logic [           3:0] pstrb = '0;
  logic [           2:0] pprot = '0;
  logic [          12:0] budget = 13'd100;
  logic [   TILES-1:0]   tile_req = '0;
  logic [TILES*8-1:0]    tile_units = '0;
  logic [   TILES-1:0]   tile_active = '0;

  // ==========================================================================
  // Netlist
  // ==========================================================================

  wire             pready;
  wire [     31:0] prdata;
  wire             pslverr;
  wire [TILES-1:0] tile_grant;
  wire             irq;

  amb_sched dut (
    .clk_i        (clk),
    .rst_ni       (rst_n),
    .psel_i       (psel),
    .penable_i    (penable),
    .pwrite_i     (pwrite),
    .paddr_i      (paddr),
    .pwdata_i     (pwdata),
    .pstrb_i      (pstrb),
    .pprot_i      (pprot),
    .pready_o     (pready),
    .prdata_o     (prdata),
    .pslverr_o    (pslverr),
    .budget_i     (budget),
    .tile_req_i   (tile_req),
    .tile_units_i (tile_units),
    .tile_active_i(tile_active),
    .tile_grant_o (tile_grant),
    .irq_o        (irq)
  );

  // ==========================================================================
  // Output checks
  // ==========================================================================

  // The reset value of every output is 0, and idle tiles get no grant
  int errors = 0;
  int unknown_at_start = 0;

  task automatic check_port(input string name, input logic [31:0] value, input string when);
    if ((^value) === 1'bx) begin
      errors++;
      if (errors <= 40) $display("FAIL %s unknown %s: %b", name, when, value);
    end else if (value != '0) begin
      errors++;
      if (errors <= 40) $display("FAIL %s %s: %h, expected 0", name, when, value);
    end
  endtask

  task automatic check_outputs(input string when);
    check_port("pready_o", 32'(pready), when);
    check_port("prdata_o", prdata, when);
    check_port("pslverr_o", 32'(pslverr), when);
    check_port("tile_grant_o", 32'(tile_grant), when);
    check_port("irq_o", 32'(irq), when);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A run whose flops do not start unknown proves nothing, so it fails
  initial begin
    #(PERIOD / 4);
    unknown_at_start = (^{pready, prdata, pslverr, tile_grant, irq}) === 1'bx;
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

    if (errors == 0) begin
      $display("PASS gate_x_sched: every output known and 0 for %0d cycles after reset", CHECKS);
    end else begin
      $display("FAIL gate_x_sched: %0d output errors", errors);
    end
    $finish;
  end

endmodule
