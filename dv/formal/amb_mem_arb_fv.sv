// ============================================================================
// amb_mem_arb_fv.sv : formal harness of the store bank arbiter
// ============================================================================

module amb_mem_arb_fv
  import amb_pkg::*;
#(
  parameter int unsigned APB_WAIT = 3
) (
  input logic               clk_i,
  input logic [CLIENTS-1:0] client_valid_i,
  input logic               apb_valid_i
);

  localparam int unsigned WAIT_W = 4;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [CLIENTS-1:0] client_gnt;
  logic               apb_gnt;

  amb_mem_arb #(
    .REQUESTERS(CLIENTS),
    .APB_WAIT  (APB_WAIT)
  ) u_arb (
    .clk_i         (clk_i),
    .rst_ni        (rst_n),
    .client_valid_i(client_valid_i),
    .apb_valid_i   (apb_valid_i),
    .client_gnt_o  (client_gnt),
    .apb_gnt_o     (apb_gnt)
  );

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Every request is held until its grant, as the store clients and the APB
  // side do
  logic [CLIENTS-1:0] client_wait_q;
  logic               apb_wait_q;
  logic [ WAIT_W-1:0] apb_waited_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      client_wait_q <= '0;
      apb_wait_q    <= 1'b0;
      apb_waited_q  <= '0;
    end else begin
      client_wait_q <= client_valid_i & ~client_gnt;
      apb_wait_q    <= apb_valid_i && !apb_gnt;
      if (apb_valid_i && !apb_gnt) apb_waited_q <= apb_waited_q + WAIT_W'(1);
      else apb_waited_q <= '0;
    end
  end

  always_comb begin
    if (rst_n) assume ((client_wait_q & ~client_valid_i) == '0 && (!apb_wait_q || apb_valid_i));
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

  logic [CLIENTS:0] grants;
  assign grants = {client_gnt, apb_gnt};

`ifdef CHECK_ONE_GRANT
  one_grant :
  assert property (@(posedge clk_i) !rst_n || (grants & (grants - (CLIENTS + 1)'(1))) == '0);
`endif

`ifdef CHECK_APB_WAIT_BOUND
  apb_wait_bound :
  assert property (@(posedge clk_i) !rst_n || 32'(apb_waited_q) <= APB_WAIT);
`endif

endmodule
