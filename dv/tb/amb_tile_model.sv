// ============================================================================
// amb_tile_model.sv : tile handshakes and scan-enable pipeline
// ============================================================================

module amb_tile_model
  import amb_tb_pkg::*;
#(
  parameter int unsigned SE_PIPE = amb_tb_pkg::SE_PIPE
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic quiesce_req_i,
  output logic quiesce_ack_o,
  input  logic isolate_i,
  input  logic test_mode_i,
  input  logic tile_reset_req_i,
  output logic tile_reset_ack_o,
  input  logic scan_en_i,
  output logic se_o
);

  // ==========================================================================
  // Scan-enable pipeline
  // ==========================================================================

  // The stages run on the ungated clock and have no reset, so they start
  // from random levels and carry scan_en_o on through an rst_ni pulse
  if (SE_PIPE == 0) begin : gen_no_stages
    assign se_o = scan_en_i;
  end else begin : gen_stages
    // The start value and the clock edge write the same flops
    /* verilator lint_off MULTIDRIVEN */
    logic [SE_PIPE-1:0] stage_q;
    /* verilator lint_on MULTIDRIVEN */

    initial begin
      bit [63:0] seed = 1;
      amb_rng    start_rng;
      void'($value$plusargs("SEED=%d", seed));
      start_rng = new(seed ^ 64'h5e5e);
      stage_q   = SE_PIPE'(start_rng.next());
    end

    always @(posedge clk_i) begin
      stage_q[0] <= scan_en_i;
      for (int unsigned i = 1; i < SE_PIPE; i++) stage_q[i] <= stage_q[i-1];
    end

    assign se_o = stage_q[SE_PIPE-1];
  end

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned quiesce_latency_min = 1;
  int unsigned quiesce_latency_max = 8;
  int unsigned reset_latency_min   = 1;
  int unsigned reset_latency_max   = 8;
  bit          withhold_quiesce    = 0;
  bit          withhold_reset      = 0;

  // Extra cycles before an acknowledge falls
  int unsigned release_delay       = 0;

  // A high acknowledge stays high after its request falls, until released
  bit          hold_quiesce_high   = 0;
  bit          hold_reset_high     = 0;

  // ==========================================================================
  // Observations
  // ==========================================================================

  int unsigned quiesce_requests;
  int unsigned reset_requests;
  int unsigned isolations;
  int unsigned early_releases;
  longint      reset_req_rise_cycle;
  longint      reset_ack_rise_cycle;
  longint      isolate_fall_cycle;
  longint      cycle;

  amb_rng rng = new(64'h7117);

  initial begin
    quiesce_ack_o    = 1'b0;
    tile_reset_ack_o = 1'b0;
  end

  always @(posedge clk_i) cycle <= cycle + 1;

  // Acknowledges arrive at a random phase, as from the tile's own clock
  task automatic settle_delay();
    #(rng.below(CLOCK_PS - 2) + 1);
  endtask

  function automatic bit quiesce_blocked();
    return quiesce_req_i ? withhold_quiesce : hold_quiesce_high;
  endfunction

  function automatic bit reset_blocked();
    return tile_reset_req_i ? withhold_reset : hold_reset_high;
  endfunction

  initial begin : quiesce_side
    int unsigned latency;
    forever begin
      @(posedge clk_i);
      if (quiesce_ack_o != quiesce_req_i && !quiesce_blocked()) begin
        latency = rng.range(quiesce_latency_min, quiesce_latency_max) +
                  (quiesce_req_i ? 0 : release_delay);
        repeat (latency) @(posedge clk_i);
        settle_delay();
        if (!quiesce_blocked()) quiesce_ack_o = quiesce_req_i;
      end
    end
  end

  initial begin : reset_side
    int unsigned latency;
    forever begin
      @(posedge clk_i);
      if (tile_reset_ack_o != tile_reset_req_i && !reset_blocked()) begin
        latency = rng.range(reset_latency_min, reset_latency_max) +
                  (tile_reset_req_i ? 0 : release_delay);
        repeat (latency) @(posedge clk_i);
        settle_delay();
        if (!reset_blocked()) tile_reset_ack_o = tile_reset_req_i;
      end
    end
  end

  // ==========================================================================
  // Isolation rules
  // ==========================================================================

  logic quiesce_req_q;
  logic reset_req_q;
  logic isolate_q;
  logic reset_ack_q;
  bit   reset_ack_seen;
  int   quiesce_ack_high;

  always @(posedge clk_i) begin
    quiesce_ack_high <= quiesce_ack_o ? quiesce_ack_high + 1 : 0;
  end

  always @(negedge clk_i) begin
    if (quiesce_req_i && !quiesce_req_q) quiesce_requests++;
    if (tile_reset_req_i && !reset_req_q) begin
      reset_requests++;
      reset_req_rise_cycle = cycle;
      reset_ack_seen       = 0;
    end
    if (tile_reset_ack_o && tile_reset_req_i) begin
      if (!reset_ack_q) reset_ack_rise_cycle = cycle;
      reset_ack_seen = 1;
    end

    if (isolate_i && !isolate_q) begin
      isolations++;
      reset_ack_seen = 0;
      if (!quiesce_req_i || quiesce_ack_high < 2) begin
        tb_error("isolate_o rose before the quiesce acknowledge");
      end
    end

    // A reset of the block resets the tile too, so the release is allowed there
    if (!isolate_i && isolate_q && rst_ni) begin
      isolate_fall_cycle = cycle;
      if (!reset_ack_seen) begin
        early_releases++;
        tb_error("isolate_o fell before tile_reset_ack_i was seen, tile traffic disturbed");
      end
    end

    if (test_mode_i && !isolate_i) tb_error("test_mode_o high while the tile is not isolated");

    quiesce_req_q = quiesce_req_i;
    reset_req_q   = tile_reset_req_i;
    isolate_q     = isolate_i;
    reset_ack_q   = tile_reset_ack_o;
  end

  // Drop a held acknowledge at once unless its request is high again
  function automatic void release_quiesce_hold();
    hold_quiesce_high = 0;
    if (!quiesce_req_i) quiesce_ack_o = 1'b0;
  endfunction

  function automatic void release_reset_hold();
    hold_reset_high = 0;
    if (!tile_reset_req_i) tile_reset_ack_o = 1'b0;
  endfunction

  function automatic void clear_counts();
    quiesce_requests = 0;
    reset_requests   = 0;
    isolations       = 0;
    early_releases   = 0;
  endfunction

endmodule
