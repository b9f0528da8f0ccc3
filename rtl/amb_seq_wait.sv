// ============================================================================
// amb_seq_wait.sv : sequencer handshakes, wait timer and watchdog
// ============================================================================

module amb_seq_wait
  import amb_pkg::*;
(
  input logic clk_i,
  /* verilator lint_off SYNCASYNCNET */  // assertions also sample the reset in disable iff
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  /* verilator lint_off UNUSEDSIGNAL */  // only the timeouts and the watchdog are read here
  input cfg_t       cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input seq_state_e state_i,
  input logic       restart_i,

  // PMU and tile handshakes, acknowledges already synchronized
  output logic pwr_req_o,
  input  logic pwr_grant_i,
  output logic quiesce_req_o,
  input  logic quiesce_ack_i,
  output logic tile_reset_req_o,
  input  logic tile_reset_ack_i,

  output logic pwr_acked_o,
  output logic quiesce_acked_o,
  output logic reset_acked_o,
  output logic handshakes_idle_o,
  output logic wait_hit_o,
  output logic watchdog_hit_o
);

  `include "amb_assert.svh"

  // ==========================================================================
  // Build constants
  // ==========================================================================

  localparam int unsigned WAIT_PRE_W = $clog2(TIMEOUT_UNIT);
  localparam int unsigned WD_PRE_W = $clog2(WATCHDOG_UNIT);
  localparam int unsigned WD_SEG_W = 8;
  localparam int unsigned WD_SEGS = WATCHDOG_W / WD_SEG_W;

  // ==========================================================================
  // Handshake agents
  // ==========================================================================

  logic pwr_need;
  logic quiesce_need;
  logic reset_need;
  logic pwr_acked;
  logic quiesce_acked;
  logic reset_acked;
  logic pwr_idle;
  logic quiesce_idle;
  logic reset_idle;
  logic others_idle;

  assign pwr_need = state_i inside {SEQ_PWR_WAIT, SEQ_QUIESCE, SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD,
                                    SEQ_CAPTURE, SEQ_BOUNDARY, SEQ_PAUSE, SEQ_DRAIN, SEQ_ABORT,
                                    SEQ_TEST_OFF, SEQ_RESET_WAIT, SEQ_RESET_HALT};

  assign quiesce_need = state_i inside {SEQ_QUIESCE, SEQ_ISOLATE, SEQ_INIT, SEQ_LOAD, SEQ_CAPTURE,
                                        SEQ_BOUNDARY, SEQ_PAUSE, SEQ_DRAIN, SEQ_ABORT, SEQ_TEST_OFF,
                                        SEQ_RESET_WAIT, SEQ_RESET_HALT};

  // The reset request falls at the same edge as isolate_o
  assign reset_need = (state_i inside {SEQ_TEST_OFF, SEQ_RESET_WAIT, SEQ_RESET_HALT}) &&
                      !reset_acked;

  amb_hs4 #(
    .ACK_SYNC(ACK_SYNC)
  ) u_pwr_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (pwr_need),
    .ack_i  (pwr_grant_i),
    .req_o  (pwr_req_o),
    .acked_o(pwr_acked),
    .idle_o (pwr_idle)
  );

  amb_hs4 #(
    .ACK_SYNC(ACK_SYNC)
  ) u_quiesce_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (quiesce_need),
    .ack_i  (quiesce_ack_i),
    .req_o  (quiesce_req_o),
    .acked_o(quiesce_acked),
    .idle_o (quiesce_idle)
  );

  amb_hs4 #(
    .ACK_SYNC(ACK_SYNC)
  ) u_reset_hs (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .need_i (reset_need),
    .ack_i  (tile_reset_ack_i),
    .req_o  (tile_reset_req_o),
    .acked_o(reset_acked),
    .idle_o (reset_idle)
  );

  assign others_idle = quiesce_idle && reset_idle;

  // ==========================================================================
  // Wait timer and watchdog
  // ==========================================================================

  seq_state_e                                last_state_q;
  logic                                      entered;
  logic       [WAIT_PRE_W-1:0]               wait_pre_q;
  logic       [ TIMEOUT_W-1:0]               wait_units_q;
  logic       [ TIMEOUT_W-1:0]               wait_limit;
  logic                                      wait_hit;
  logic       [  WD_PRE_W-1:0]               wd_pre_q;
  logic       [   WD_SEGS-1:0][WD_SEG_W-1:0] wd_units_q;
  logic       [   WD_SEGS-2:0]               wd_carry_q;
  logic       [   WD_SEGS-1:0]               wd_step;
  logic                                      wd_hit_q;

  always_comb begin
    unique case (state_i)
      SEQ_HS_WAIT, SEQ_PWR_WAIT, SEQ_PAUSE: wait_limit = cfg_i.pwr_timeout;
      SEQ_QUIESCE:                          wait_limit = cfg_i.quiesce_timeout;
      SEQ_RESET_WAIT:                       wait_limit = cfg_i.reset_timeout;
      default:                              wait_limit = '0;
    endcase
  end

  // Every state starts a fresh wait in its first cycle
  assign entered  = state_i != last_state_q;
  assign wait_hit = !entered && (wait_limit != '0) && (wait_units_q == wait_limit);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_state_q <= SEQ_IDLE;
      wait_pre_q   <= '0;
      wait_units_q <= '0;
    end else if (entered) begin
      last_state_q <= state_i;
      wait_pre_q   <= '0;
      wait_units_q <= '0;
    end else begin
      wait_pre_q <= wait_pre_q + 1'b1;
      if (wait_pre_q == '1) begin
        wait_units_q <= wait_units_q + 1'b1;
      end
    end
  end

  // The watchdog count steps in bytes with a registered carry. A carry
  // ripples through in three cycles, well inside one unit, and the partial
  // values seen meanwhile were all passed earlier, so no early hit results.
  assign wd_step = {wd_carry_q, wd_pre_q == '1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wd_pre_q   <= '0;
      wd_units_q <= '0;
      wd_carry_q <= '0;
      wd_hit_q   <= 1'b0;
    end else if (state_i == SEQ_IDLE || restart_i) begin
      wd_pre_q   <= '0;
      wd_units_q <= '0;
      wd_carry_q <= '0;
      wd_hit_q   <= 1'b0;
    end else begin
      wd_pre_q <= wd_pre_q + 1'b1;
      for (int unsigned seg = 0; seg < WD_SEGS; seg++) begin
        if (wd_step[seg]) begin
          wd_units_q[seg] <= wd_units_q[seg] + 1'b1;
        end
      end
      for (int unsigned seg = 0; seg < WD_SEGS - 1; seg++) begin
        wd_carry_q[seg] <= wd_step[seg] && (wd_units_q[seg] == '1);
      end
      wd_hit_q <= (cfg_i.watchdog != '0) && (wd_units_q == cfg_i.watchdog);
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign pwr_acked_o       = pwr_acked;
  assign quiesce_acked_o   = quiesce_acked;
  assign reset_acked_o     = reset_acked;
  assign handshakes_idle_o = pwr_idle && others_idle;
  assign wait_hit_o        = wait_hit;
  assign watchdog_hit_o    = wd_hit_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `AMB_ASSERT(seq_power_after_handshakes_idle, $rose(pwr_req_o) |-> $past(others_idle))

endmodule
