// ============================================================================
// tb_amb_bisect.sv : bisection search unit testbench
// ============================================================================

module tb_amb_bisect
  import amb_pkg::*;
#(
  parameter int unsigned MISR_W = 64,
  parameter int unsigned SEED   = 1,
  parameter int unsigned RUNS   = 3000
);

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Clock, reset and unit
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int   errors = 0;

  always #5 clk = ~clk;

  logic           [PREFIX_W-1:0] length;
  logic           [ INDEX_W-1:0] interval;
  logic                          accept;
  logic                          search;
  logic                          replay;
  logic                          stop;
  bisect_cause_e                 stop_cause;
  logic                          post;
  logic                          clear;
  replay_sig_t                   replay_sig;
  logic           [PREFIX_W-1:0] prefix;
  logic                          verdict;
  logic                          complete;
  bisect_result_t                result;
  logic                          post_out;

  amb_bisect #(
    .MISR_W(MISR_W)
  ) u_dut (
    .clk_i       (clk),
    .rst_ni      (rst_ni),
    .length_i    (length),
    .interval_i  (interval),
    .accept_i    (accept),
    .search_i    (search),
    .replay_i    (replay),
    .stop_i      (stop),
    .stop_cause_i(stop_cause),
    .post_i      (post),
    .clear_i     (clear),
    .replay_sig_i(replay_sig),
    .prefix_o    (prefix),
    .verdict_o   (verdict),
    .complete_o  (complete),
    .result_o    (result),
    .post_o      (post_out)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  typedef logic [MAX_MISR_W-1:0] word_t;

  function automatic word_t rnd_word();
    return {rnd64(), rnd64()};
  endfunction

  function automatic word_t low_bits(word_t value);
    return value & ((word_t'(1) << MISR_W) - 1);
  endfunction

  task automatic check(bit condition, string what);
    if (!condition) begin
      errors++;
      if (errors <= 20) $display("ERROR %0t: %s", $time, what);
    end
  endtask

  task automatic idle_inputs();
    accept     = 1'b0;
    search     = 1'b0;
    replay     = 1'b0;
    stop       = 1'b0;
    post       = 1'b0;
    clear      = 1'b0;
    replay_sig = '0;
  endtask

  task automatic step(int cycles = 1);
    repeat (cycles) begin
      @(posedge clk);
      #1;
      idle_inputs();
    end
  endtask

  // One-cycle pulses counted at the output
  int posts_seen = 0;
  always @(posedge clk) if (rst_ni && post_out) posts_seen++;

  // ==========================================================================
  // One run against the search of the specification
  // ==========================================================================

  // Answers: a threshold (fail from prefix t on, never when t = I + 1) or
  // independent random answers. A stop can cut the run at a chosen replay,
  // before the search or during the closing steps.
  task automatic one_run();
    int unsigned   len;
    int unsigned   k;
    int unsigned   threshold;
    bit            random_answers;
    int unsigned   stop_at;
    bit            stop_before;
    bisect_cause_e cause_given;
    int unsigned   lo;
    int unsigned   hi;
    int unsigned   m;
    int unsigned   replays;
    int unsigned   limit;
    word_t         hi_signature;
    bit            confirmed;
    bit            stopped;
    bisect_cause_e expect_cause;
    int            posts_before;

    case (rnd(4))
      0:       len = 1;
      1:       len = 1 << rnd(16);
      2:       len = rnd_between(2, 40);
      default: len = rnd_between(1, 65535);
    endcase
    len            = (len > 65535) ? 65535 : len;
    k              = rnd(256);
    threshold      = rnd_between(1, int'(len) + 1);
    random_answers = chance(25);
    stop_at        = chance(25) ? rnd_between(1, 18) : 0;
    stop_before    = stop_at == 0 && chance(5);
    cause_given    = bisect_cause_e'(rnd_between(3, 5));
    limit          = 1 + $clog2(len);

    length         = PREFIX_W'(len);
    interval       = INDEX_W'(k);

    // Accepted request: busy with cleared results from the next cycle
    accept         = 1'b1;
    step();
    check(result.busy && !result.done && result.cause == BISECT_NONE && result.replays == '0 &&
          result.pattern == '0 && result.signature == '0, "results not cleared at the accept");
    step(rnd_between(4, 8));

    if (stop_before) begin
      stop       = 1'b1;
      stop_cause = cause_given;
      post       = 1'b1;
      step();
      check(post_out && result.done && !result.busy && result.cause == cause_given,
            "stop before the search not posted with its cause");
      check(result.replays == '0 && result.pattern == '0, "stop before the search left results");
      step(rnd_between(1, 3));
      return;
    end

    search = 1'b1;
    step(rnd_between(8, 12));

    lo           = 0;
    hi           = len;
    m            = len;
    replays      = 0;
    confirmed    = 1'b0;
    stopped      = 1'b0;
    hi_signature = '0;
    forever begin
      check(32'(prefix) == m, $sformatf("prefix %0d, expected %0d", prefix, m));
      replay = 1'b1;
      replays++;
      step();
      check(32'(result.replays) == replays, "replay count not shown while busy");
      check(!verdict, "verdict left from the previous replay");
      step(rnd_between(0, 6));

      if (stop_at == replays) begin
        stop       = 1'b1;
        stop_cause = cause_given;
        stopped    = 1'b1;
        step();
        break;
      end

      // The MISR answers for prefix m, with noise above MISR_W
      begin
        bit    fail;
        word_t golden;
        word_t signature;
        fail      = random_answers ? chance(50) : (m >= threshold);
        golden    = rnd_word();
        signature = fail ? golden ^ low_bits(rnd_word() | word_t'(1)) : golden;
        signature = signature ^ (rnd_word() & ~low_bits('1));
        replay_sig.valid     = 1'b1;
        replay_sig.signature = signature;
        replay_sig.golden    = golden;
        step();
        if (fail) begin
          hi           = m;
          hi_signature = low_bits(signature);
        end else begin
          lo = m;
        end
        if (replays == 1 && !fail) break;
        confirmed = 1'b1;
      end
      check(verdict, "no verdict after the replay signature");
      if (hi - lo <= 1) begin
        check(complete, "search not complete with adjacent bounds");
        break;
      end
      check(!complete, "search complete early");
      check(replays < limit, "search past 1 + ceil(log2 I) replays");
      m = (lo + hi) / 2;
      step(rnd_between(0, 4));
    end

    // Closing steps, where a late stop may still come
    step(rnd_between(1, 6));
    if (!stopped && stop_at == 0 && chance(5)) begin
      stop       = 1'b1;
      stop_cause = BISECT_TIMEOUT;
      stopped    = 1'b1;
      cause_given = BISECT_TIMEOUT;
    end
    if (stopped) expect_cause = cause_given;
    else if (!confirmed) expect_cause = BISECT_NOT_REPRODUCED;
    else expect_cause = BISECT_FOUND;

    posts_before = posts_seen;
    post         = 1'b1;
    step();
    check(post_out && !result.busy && result.done, "post pulse or flags missing");
    check(result.cause == expect_cause,
          $sformatf("cause %0d, expected %0d", result.cause, expect_cause));
    check(32'(result.replays) == replays,
          $sformatf("replays %0d, expected %0d", result.replays, replays));
    check(replays <= limit, "more than 1 + ceil(log2 I) replays");
    if (expect_cause == BISECT_FOUND) begin
      check(32'(result.pattern) == k * len + hi - 1,
            $sformatf("pattern %0d, expected %0d", result.pattern, k * len + hi - 1));
      check(result.signature == hi_signature, "signature not the one recorded for hi");
    end else begin
      check(result.pattern == '0 && result.signature == '0, "pattern or signature without found");
    end

    // A second post while not busy changes nothing
    post = 1'b1;
    step();
    check(posts_seen == posts_before + 1, "post pulse not exactly once");
    check(result.done && result.cause == expect_cause, "result changed after the post");
    step(rnd_between(1, 3));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    rnd_seed(64'(SEED));
    idle_inputs();
    stop_cause = BISECT_NONE;
    length     = '0;
    interval   = '0;
    repeat (3) @(posedge clk);
    #1 rst_ni = 1'b1;
    step(2);

    for (int unsigned run = 0; run < RUNS; run++) begin
      one_run();

      // Clear while idle empties the results, sometimes with a reset
      if (chance(20)) begin
        clear = 1'b1;
        step();
        check(result == '0, "clear while idle left results");
      end else if (chance(5)) begin
        rst_ni = 1'b0;
        step();
        check(result == '0 && !post_out && !complete && !verdict, "reset left results");
        rst_ni = 1'b1;
        step();
      end
    end

    if (errors == 0) $display("PASS tb_amb_bisect_w%0d", MISR_W);
    else $display("FAIL tb_amb_bisect_w%0d: %0d errors", MISR_W, errors);
    $finish;
  end

endmodule
