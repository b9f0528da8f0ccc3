// ============================================================================
// amb_mem_arb.sv : store bank arbiter with a bounded APB wait
// ============================================================================

`include "amb_assert.svh"

module amb_mem_arb #(
  parameter int unsigned REQUESTERS = 5,
  parameter int unsigned APB_WAIT   = 3
) (
  input  logic                  clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                  rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic [REQUESTERS-1:0] client_valid_i,
  input  logic                  apb_valid_i,
  output logic [REQUESTERS-1:0] client_gnt_o,
  output logic                  apb_gnt_o
);

  localparam int unsigned WAIT_W = $clog2(APB_WAIT + 1);

  // ==========================================================================
  // Priority
  // ==========================================================================

  // Index 0 is the highest client priority. APB takes every slot that no
  // client wants, and any slot once it has waited APB_WAIT cycles.
  logic [    WAIT_W-1:0] wait_q;
  logic                  apb_urgent;
  logic [REQUESTERS-1:0] first_client;

  assign apb_urgent = wait_q == WAIT_W'(APB_WAIT);
  always_comb begin
    logic higher;
    higher = 1'b0;
    for (int c = 0; c < REQUESTERS; c++) begin
      first_client[c] = client_valid_i[c] && !higher;
      higher          = higher || client_valid_i[c];
    end
  end

  assign apb_gnt_o    = apb_valid_i && (apb_urgent || client_valid_i == '0);
  assign client_gnt_o = (apb_valid_i && apb_urgent) ? '0 : first_client;

  // ==========================================================================
  // APB wait count
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (apb_valid_i && !apb_gnt_o) begin
      wait_q <= wait_q + 1'b1;
    end else begin
      wait_q <= '0;
    end
  end

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(one_grant, $onehot0({client_gnt_o, apb_gnt_o}))
  `AMB_ASSERT(grant_requested, (client_gnt_o & ~client_valid_i) == '0 && (apb_gnt_o -> apb_valid_i))
  `AMB_ASSERT(slot_not_wasted,
              (client_valid_i != '0 || apb_valid_i) |-> (client_gnt_o != '0 || apb_gnt_o))
  `AMB_ASSERT(apb_wait_bound, 32'(wait_q) <= APB_WAIT)
  `AMB_ASSERT(apb_wait_served, apb_valid_i && apb_urgent |-> apb_gnt_o)
  `AMB_COVER(apb_forced, apb_valid_i && apb_urgent && client_valid_i != '0)

endmodule
