// ============================================================================
// tb_amb_sync.sv : synchronizer latency and reset against a delay line
// ============================================================================

module tb_amb_sync;

  parameter int unsigned WIDTH = 3;
  parameter int unsigned STAGES = 2;
  parameter int unsigned SEED = 1;
  parameter int unsigned CYCLES = 20000;

  // ==========================================================================
  // Clock, reset and the unit
  // ==========================================================================

  logic clk = 1'b0;
  always #5 clk = ~clk;

  logic             rst_n;
  logic [WIDTH-1:0] d;
  logic [WIDTH-1:0] q;

  amb_sync #(
    .WIDTH (WIDTH),
    .STAGES(STAGES)
  ) dut (
    .clk_i (clk),
    .rst_ni(rst_n),
    .d_i   (d),
    .q_o   (q)
  );

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Reference delay line
  // ==========================================================================

  // Entry k holds the input sampled k + 1 edges ago, zero after a reset
  logic [WIDTH-1:0] line [STAGES];
  int               errors;
  int               checks;
  int               resets;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (line[k]) line[k] <= '0;
    end else begin
      line[0] <= d;
      for (int k = 1; k < STAGES; k++) line[k] <= line[k-1];
    end
  end

  // Output seen just before each edge, and while reset is low
  always @(negedge clk) begin
    checks++;
    if (q !== line[STAGES-1]) begin
      errors++;
      if (errors <= 10) begin
        $display("ERROR cycle %0d: q %b, expected %b (reset %b)", checks, q, line[STAGES-1], rst_n);
      end
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  initial begin
    rnd_seed(64'hC2B2_AE3D_27D4_EB4F ^ 64'(SEED));
    d     = '0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      // Long steady runs as well as single-cycle pulses
      if (chance(40)) d = WIDTH'(rnd64());

      // Reset in mid-traffic, asserted between edges
      if (chance(1)) begin
        #2 rst_n = 1'b0;
        resets++;
        repeat (rnd_between(1, 3)) @(posedge clk);
        #3 rst_n = 1'b1;
      end
    end

    if (resets == 0) begin
      errors++;
      $display("ERROR no reset was applied in mid-traffic");
    end
    if (errors == 0) begin
      $display("PASS amb_sync_w%0d_s%0d (%0d checks, %0d resets)", WIDTH, STAGES, checks, resets);
      $finish;
    end else begin
      $display("FAIL amb_sync_w%0d_s%0d (%0d errors)", WIDTH, STAGES, errors);
      $fatal(1);
    end
  end

endmodule
