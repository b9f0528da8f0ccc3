// ============================================================================
// amb_pmu_model.sv : test-power grant with latency and withdrawal
// ============================================================================

module amb_pmu_model
  import amb_tb_pkg::*;
(
  input  logic clk_i,
  input  logic pwr_req_i,
  output logic pwr_grant_o
);

  // ==========================================================================
  // Knobs
  // ==========================================================================

  int unsigned latency_min = 1;
  int unsigned latency_max = 8;
  bit          hold_off    = 0;

  // Extra cycles before the grant falls
  int unsigned release_delay = 0;

  // Withdrawal in progress, set by withdraw()
  bit          withdrawn   = 0;

  // A high grant stays high after the request falls, until release_hold()
  bit          hold_high   = 0;

  int unsigned requests;
  int unsigned withdrawals;
  longint      cycle;

  amb_rng rng = new(64'h9e7);

  initial pwr_grant_o = 1'b0;

  always @(posedge clk_i) cycle <= cycle + 1;

  function automatic bit blocked();
    return pwr_req_i ? hold_off || withdrawn : hold_high;
  endfunction

  initial begin : grant_side
    int unsigned latency;
    logic        req_q = 1'b0;
    forever begin
      @(posedge clk_i);
      if (pwr_req_i && !req_q) requests++;
      req_q = pwr_req_i;
      if (pwr_grant_o != pwr_req_i && !blocked()) begin
        latency = rng.range(latency_min, latency_max) + (pwr_req_i ? 0 : release_delay);
        repeat (latency) @(posedge clk_i);
        #(rng.below(CLOCK_PS - 2) + 1);
        if (!blocked()) pwr_grant_o = pwr_req_i;
      end
    end
  end

  // Takes the grant away for a number of cycles, then gives it back
  task automatic withdraw(int unsigned cycles);
    withdrawals++;
    withdrawn = 1;
    @(posedge clk_i);
    #(rng.below(CLOCK_PS - 2) + 1);
    pwr_grant_o = 1'b0;
    repeat (cycles) @(posedge clk_i);
    withdrawn = 0;
  endtask

  // Drops a held grant at once unless the request is high again
  function automatic void release_hold();
    hold_high = 0;
    if (!pwr_req_i) pwr_grant_o = 1'b0;
  endfunction

endmodule
