// ============================================================================
// amb_sched_gate.sv : amb_sched shell around the scheduler netlist
// ============================================================================

// The netlist module is renamed amb_sched_netlist before the build. This
// shell keeps the name, parameters and ports of amb_sched, so the unit
// testbench instantiates it as it does the RTL.
module amb_sched
  import amb_pkg::PWR_UNITS_W;
  import amb_sched_pkg::*;
#(
  parameter int unsigned TILES       = 32,
  parameter int unsigned COST_LIMIT  = 255,
  parameter int unsigned SYNC_STAGES = 2
) (
  input logic clk_i,
  input logic rst_ni,

  input  logic                psel_i,
  input  logic                penable_i,
  input  logic                pwrite_i,
  input  logic [SCHED_AW-1:0] paddr_i,
  input  logic [SCHED_DW-1:0] pwdata_i,
  input  logic [         3:0] pstrb_i,
  input  logic [         2:0] pprot_i,
  output logic                pready_o,
  output logic [SCHED_DW-1:0] prdata_o,
  output logic                pslverr_o,

  input logic [BUDGET_W-1:0] budget_i,

  input  logic [TILES-1:0]                  tile_req_i,
  input  logic [TILES-1:0][PWR_UNITS_W-1:0] tile_units_i,
  input  logic [TILES-1:0]                  tile_active_i,
  output logic [TILES-1:0]                  tile_grant_o,

  output logic irq_o
);

  // The netlist is one build, so a testbench of another build stops here
  if (TILES != 32 || COST_LIMIT != 255 || SYNC_STAGES != 2) begin : g_build
    $error("the scheduler netlist is the sched32 build: TILES 32, COST_LIMIT 255, SYNC_STAGES 2");
  end

  amb_sched_netlist u_netlist (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .psel_i       (psel_i),
    .penable_i    (penable_i),
    .pwrite_i     (pwrite_i),
    .paddr_i      (paddr_i),
    .pwdata_i     (pwdata_i),
    .pstrb_i      (pstrb_i),
    .pprot_i      (pprot_i),
    .pready_o     (pready_o),
    .prdata_o     (prdata_o),
    .pslverr_o    (pslverr_o),
    .budget_i     (budget_i),
    .tile_req_i   (tile_req_i),
    .tile_units_i (tile_units_i),
    .tile_active_i(tile_active_i),
    .tile_grant_o (tile_grant_o),
    .irq_o        (irq_o)
  );

endmodule
