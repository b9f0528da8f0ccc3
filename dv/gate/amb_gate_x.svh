// ============================================================================
// amb_gate_x.svh : clock, reset and checks of the gate-X benches
// ============================================================================

// The including bench defines PERIOD, CHECKS and TEST ahead of this file,
// names its netlist instance dut, and defines the task check_outputs and the
// function outputs_unknown for the outputs other than APB

  // ==========================================================================
  // Clock and reset
  // ==========================================================================

  logic clk = 1'b0;
  logic run_clock = 1'b0;
  logic rst_n = 1'b1;

  always begin
    #(PERIOD / 2);
    if (run_clock) clk = ~clk;
  end

  // ==========================================================================
  // APB slave
  // ==========================================================================

  // Port widths are read from the netlist, so the bench follows whichever
  // build was synthesized. Icarus accepts $bits of an instance port here.
  localparam int AW     = $bits(dut.paddr_i);
  localparam int DW     = $bits(dut.pwdata_i);
  localparam int STRB_W = $bits(dut.pstrb_i);
  localparam int PROT_W = $bits(dut.pprot_i);

  // Every input idles at a known value, as the SoC holds it during reset
  logic              psel = 1'b0;
  logic              penable = 1'b0;
  logic              pwrite = 1'b0;
  logic [    AW-1:0] paddr = '0;
  logic [    DW-1:0] pwdata = '0;
  logic [STRB_W-1:0] pstrb = '0;
  logic [PROT_W-1:0] pprot = '0;

  wire               pready;
  wire  [    DW-1:0] prdata;
  wire               pslverr;

  // ==========================================================================
  // Port checks
  // ==========================================================================

  int errors = 0;
  int unknown_at_start = 0;

  function automatic void port_error(input string message);
    errors++;
    if (errors <= 40) $display("FAIL %s", message);
  endfunction

  // One output at its own width, in a task that has the argument when
`define AMB_GATE_X_PORT(NAME, VALUE) \
  begin \
    if ((^(VALUE)) === 1'bx) port_error($sformatf("%s unknown %s: %b", NAME, when, VALUE)); \
    else if ((VALUE) != '0) port_error($sformatf("%s %s: %h, reset value 0", NAME, when, VALUE)); \
  end

  task automatic check_all(input string when);
    `AMB_GATE_X_PORT("pready_o", pready);
    `AMB_GATE_X_PORT("prdata_o", prdata);
    `AMB_GATE_X_PORT("pslverr_o", pslverr);
    check_outputs(when);
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  // A run whose flops do not start unknown proves nothing, so it fails
  initial begin
    #(PERIOD / 4);
    unknown_at_start = (^{pready, prdata, pslverr}) === 1'bx || outputs_unknown();
    if (!unknown_at_start) begin
      errors++;
      $display("FAIL outputs known before reset, so the flops did not start unknown");
    end

    rst_n = 1'b0;
    #(PERIOD / 4);
    run_clock = 1'b1;
    repeat (4) @(posedge clk);
    @(negedge clk);
    check_all("in reset");

    rst_n = 1'b1;
    for (int cycle = 1; cycle <= CHECKS; cycle++) begin
      @(negedge clk);
      check_all($sformatf("%0d cycles after reset", cycle));
    end

    if (errors == 0) begin
      $display("PASS %s: every output known and 0 for %0d cycles after reset", TEST, CHECKS);
    end else begin
      $display("FAIL %s: %0d output errors", TEST, errors);
    end
    $finish;
  end
