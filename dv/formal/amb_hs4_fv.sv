// ============================================================================
// amb_hs4_fv.sv : formal harness of the four-phase requester
// ============================================================================
// Without SYNC_FRONT the requester sees a free acknowledge. With it the
// acknowledge is a free pin that reaches the requester through amb_sync, as
// in amb_top, so the pin may be high when the reset ends.

module amb_hs4_fv (
  input logic clk_i,
  input logic need_i,
  input logic ack_i
);

  localparam int unsigned STAGES = 2;

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  logic ack;
  logic req;
  logic acked;
  logic idle;

`ifdef SYNC_FRONT
  amb_sync #(
    .WIDTH (1),
    .STAGES(STAGES)
  ) u_sync (
    .clk_i (clk_i),
    .rst_ni(rst_n),
    .d_i   (ack_i),
    .q_o   (ack)
  );
`else
  assign ack = ack_i;
`endif

  amb_hs4 #(
    .ACK_SYNC(STAGES)
  ) u_hs4 (
    .clk_i  (clk_i),
    .rst_ni (rst_n),
    .need_i (need_i),
    .ack_i  (ack),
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
      seen_q <= req && (seen_q || ack);
    end
  end

  // A pin sample taken after the reset has left the synchronizer once fill_q
  // is all ones; low_seen_q records such a sample of a low acknowledge
  logic [STAGES-1:0] fill_q;
  logic              low_seen_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      fill_q     <= '0;
      low_seen_q <= 1'b0;
    end else begin
      fill_q     <= {fill_q[STAGES-2:0], 1'b1};
      low_seen_q <= low_seen_q || (fill_q[STAGES-1] && !ack);
    end
  end

`ifdef CHECK_REQ_HELD_UNTIL_ACK
  req_held_until_ack :
  assert property (@(posedge clk_i) !(rst_n && req_q && !req) || seen_q);
`endif

  // The first request after the reset rises only after the pin acknowledge
  // has been sampled low after the reset, so an acknowledge still high from
  // before the reset is never taken for this request's
`ifdef CHECK_ACK_SAMPLED_AFTER_RESET
  ack_sampled_after_reset :
  assert property (@(posedge clk_i) !(rst_n && !req_q && req) || low_seen_q);
`endif

endmodule
