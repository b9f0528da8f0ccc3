// ============================================================================
// amb_unit_span.svh : visible span of the top-up data
// ============================================================================

// Included inside a unit testbench with the parameters CHAINS and PRPG_W

  function automatic longint unsigned choose(int n, int k);
    longint unsigned value = 1;
    if (k < 0 || n < 0 || k > n) return 0;
    for (int i = 1; i <= k; i++) begin
      value = value * (longint'(n) - longint'(k) + longint'(i)) / longint'(i);
    end
    return value;
  endfunction

  // Visible span V = M + 1 + U (interface specification 5.2 and 9.2)
  function automatic int visible_span();
    int taps = 0;
    int shape;
    int span;
    int upper;
    for (int t = 3; t <= 7; t += 2) begin
      if (taps == 0 && choose(PRPG_W - 8, t - 1) >= longint'(2 * CHAINS)) taps = t;
    end
    shape = taps - 1;
    while (choose(shape, taps - 1) < longint'(2 * CHAINS)) shape++;
    span  = shape + 7;
    upper = int'(PRPG_W) - 1 - span;
    if (upper > int'(CHAINS)) upper = int'(CHAINS);
    if (upper > span + 1) upper = span + 1;
    return span + 1 + upper;
  endfunction
