// ============================================================================
// amb_hs4.sv : four-phase handshake requester
// ============================================================================

module amb_hs4 #(
  // Flops of the synchronizer in front of ack_i, which shows its reset value
  // for this many cycles after rst_ni rises
  parameter int unsigned ACK_SYNC = 2
) (
  input  logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input  logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  input  logic need_i,
  input  logic ack_i,
  output logic req_o,
  output logic acked_o,
  output logic idle_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Handshake state
  // ==========================================================================

  typedef enum logic [1:0] {
    HS_IDLE = 2'd0,
    HS_REQ  = 2'd1,
    HS_HELD = 2'd2,
    HS_DROP = 2'd3
  } hs_state_e;

  localparam int unsigned SETTLE_W = $clog2(ACK_SYNC + 1);

  hs_state_e                state_d;
  hs_state_e                state_q;
  logic                     req_d;
  logic                     req_q;
  logic                     ack_sampled;
  logic      [SETTLE_W-1:0] settle_q;

  // For ACK_SYNC cycles after rst_ni rises ack_i carries the synchronizer's
  // reset value, not a sample of the pin. ack_sampled rises once ack_i holds
  // a pin sample taken after the reset, and stays high until the next reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= '0;
    end else if (!ack_sampled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  assign ack_sampled = settle_q == SETTLE_W'(ACK_SYNC);

  // An acknowledge that is high in idle belongs to an earlier handshake, so it
  // is waited out before a new request. This covers acknowledges still high
  // when rst_ni rises, which is why the reset state is HS_DROP, left only when
  // ack_i has been seen low in a pin sample taken after the reset.
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      HS_IDLE: begin
        if (ack_i) begin
          state_d = HS_DROP;
        end else if (need_i) begin
          state_d = HS_REQ;
        end
      end
      HS_REQ: begin
        if (ack_i) begin
          state_d = need_i ? HS_HELD : HS_DROP;
        end
      end
      HS_HELD: begin
        if (!need_i) begin
          state_d = HS_DROP;
        end
      end
      HS_DROP: begin
        if (ack_sampled && !ack_i) begin
          state_d = HS_IDLE;
        end
      end
      default: begin
        state_d = HS_DROP;
      end
    endcase
  end

  assign req_d = (state_d == HS_REQ) || (state_d == HS_HELD);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= HS_DROP;
      req_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      req_q   <= req_d;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign req_o   = req_q;
  assign acked_o = req_q && ack_i;
  assign idle_o  = state_q == HS_IDLE;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AMB_ASSERT(hs4_req_matches_state, req_q == ((state_q == HS_REQ) || (state_q == HS_HELD)))
  `AMB_ASSERT(hs4_req_held_until_ack, (state_q == HS_REQ && !ack_i) |=> req_q)
  `AMB_ASSERT(hs4_req_falls_after_ack, (req_q && !req_d) |-> (state_q == HS_HELD || ack_i))
  `AMB_ASSERT(hs4_req_rises_after_ack_low, (!req_q && req_d) |-> (state_q == HS_IDLE && !ack_i))
  `AMB_ASSERT(hs4_idle_after_sampled_ack, (state_q == HS_IDLE) |-> ack_sampled)
  `AMB_ASSERT_KNOWN(hs4_req_known, req_o)
  `AMB_ASSERT_KNOWN(hs4_idle_known, idle_o)

  `AMB_COVER(hs4_withdrawn, state_q == HS_REQ && !need_i && ack_i)
  `AMB_COVER(hs4_ack_dropped_while_held, state_q == HS_HELD && !ack_i)
  `AMB_COVER(hs4_stale_ack, state_q == HS_IDLE && ack_i)
  `AMB_COVER(hs4_stale_ack_after_reset, ack_sampled && !$past(ack_sampled) && ack_i)

endmodule
