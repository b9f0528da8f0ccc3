// ============================================================================
// amb_sched_gate_x_tb.sv : scheduler netlist reset from unknown state
// ============================================================================

`timescale 1ps / 1ps

module amb_sched_gate_x_tb;

  localparam int    PERIOD = 3125;
  localparam int    CHECKS = 48;
  localparam string TEST   = "gate_x_sched";

  `include "amb_gate_x.svh"

  // Port widths of the build, read from the netlist as in the include
  localparam int BUDGET_W = $bits(dut.budget_i);
  localparam int TILES    = $bits(dut.tile_grant_o);
  localparam int UNITS_W  = $bits(dut.tile_units_i);

  // ==========================================================================
  // Inputs
  // ==========================================================================

  // Idle tiles and a known budget
  logic [BUDGET_W-1:0] budget = BUDGET_W'(100);
  logic [   TILES-1:0] tile_req = '0;
  logic [ UNITS_W-1:0] tile_units = '0;
  logic [   TILES-1:0] tile_active = '0;

  // ==========================================================================
  // Netlist
  // ==========================================================================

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
  task automatic check_outputs(input string when);
    `AMB_GATE_X_PORT("tile_grant_o", tile_grant);
    `AMB_GATE_X_PORT("irq_o", irq);
  endtask

  function automatic bit outputs_unknown();
    return (^{tile_grant, irq}) === 1'bx;
  endfunction

endmodule
