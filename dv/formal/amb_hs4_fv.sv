// ============================================================================
// amb_hs4_fv.sv : formal harness of the four-phase requester
// ============================================================================

module amb_hs4_fv (
  input logic clk_i,
  input logic need_i,
  input logic ack_i
);

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic req;
  logic acked;
  logic idle;

  amb_hs4 u_hs4 (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .need_i (need_i),
    .ack_i  (ack_i),
    .req_o  (req),
    .acked_o(acked),
    .idle_o (idle)
  );

  // The acknowledge seen high since the request rose, and the request before
  logic req_q;
  logic seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      req_q  <= 1'b0;
      seen_q <= 1'b0;
    end else begin
      req_q  <= req;
      seen_q <= req && (seen_q || ack_i);
    end
  end

`ifdef CHECK_REQ_HELD_UNTIL_ACK
  req_held_until_ack :
  assert property (@(posedge clk_i) !(rst_n && req_q && !req) || seen_q);
`endif

endmodule
