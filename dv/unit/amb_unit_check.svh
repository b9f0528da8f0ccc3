// ============================================================================
// amb_unit_check.svh : clock, error count and verdict of unit testbenches
// ============================================================================

// Included inside a testbench module that declares clk, CLK_PS and
// ERROR_LIMIT ahead of it, found through the -I of dv/unit

  // ==========================================================================
  // Clock
  // ==========================================================================

  initial begin
    clk = 1'b0;
    forever #(CLK_PS / 2) clk = ~clk;
  end

  // ==========================================================================
  // Errors and verdict
  // ==========================================================================

  int unsigned errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= ERROR_LIMIT) $display("ERROR at %0t ps: %s", $time, message);
  endfunction

  // Prints one cover count with its name padded to width, and returns 1 when
  // the case was never reached
  function automatic bit case_missing(string name, int unsigned width, int unsigned count);
    string label = name;
    while (label.len() < width) label = {label, " "};
    $display("  %s %0d", label, count);
    if (count != 0) return 1'b0;
    $display("ERROR: case %s never reached", name);
    return 1'b1;
  endfunction

  task automatic finish_unit(string bench, bit missing);
    if (errors == 0 && !missing) begin
      $display("PASS %s", bench);
    end else begin
      $display("FAIL %s", bench);
      $fatal(1);
    end
    $finish;
  endtask

  // Fails the run once limit_ps has passed
  task automatic watchdog(string bench, longint limit_ps);
    #(limit_ps);
    $display("FAIL %s (timeout)", bench);
    $fatal(1);
  endtask
