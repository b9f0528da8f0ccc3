// ============================================================================
// tb_amb_misr.sv : unit testbench of the MISR, compare and dump
// ============================================================================

module tb_amb_misr;
  import amb_pkg::*;

  parameter int unsigned MISR_W = 64;
  parameter int unsigned INTERVALS = 64;
  parameter int unsigned SEED = 1;
  parameter int unsigned SESSIONS = 30;

  localparam int unsigned SIG_WORDS = (MISR_W + 63) / 64;
  localparam int unsigned STORE_SIZE = 4096;
  localparam int unsigned IDLE_LIMIT = 200;

  typedef logic [MISR_W-1:0] sig_t;

  // ==========================================================================
  // DUT
  // ==========================================================================

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  cfg_t        cfg;
  load_ctl_t   load_ctl;
  sig_t        comp;
  logic        comp_valid;
  logic        comp_end;
  bank_req_t   gold_req;
  bank_rsp_t   gold_rsp;
  bank_req_t   dump_req;
  bank_rsp_t   dump_rsp;
  sig_report_t report;
  logic        idle;

  amb_misr #(
      .MISR_W   (MISR_W),
      .INTERVALS(INTERVALS)
  ) u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .cfg_i              (cfg),
      .load_ctl_i         (load_ctl),
      .comp_i             (comp),
      .comp_valid_i       (comp_valid),
      .comp_interval_end_i(comp_end),
      .gold_req_o         (gold_req),
      .gold_rsp_i         (gold_rsp),
      .dump_req_o         (dump_req),
      .dump_rsp_i         (dump_rsp),
      .sig_report_o       (report),
      .idle_o             (idle)
  );

  always #5 clk = ~clk;

  // ==========================================================================
  // Reference MISR, from the update rule of the specification
  // ==========================================================================

  localparam logic [127:0] POLY_TABLE = default_poly(MISR_W);

  // Shift toward cell 0, feed cell 0 back through the polynomial mask
  function automatic sig_t misr_step(sig_t m, sig_t x);
    sig_t poly = POLY_TABLE[MISR_W-1:0];
    sig_t next = m >> 1;
    if (m[0]) next ^= poly;
    return next ^ x;
  endfunction

  // ==========================================================================
  // Store model: one grant per bank and cycle, dump before gold, and slots
  // taken away at random as by APB traffic
  // ==========================================================================

  logic   [63:0] mem           [STORE_SIZE];
  int            steal_percent;
  int            steal_limit;
  int            gold_blackout;
  int            errors;
  int            gold_reads;
  int            dump_writes;
  longint        cycle;

  typedef struct packed {
    logic        valid;
    logic [63:0] data;
  } ret_t;

  ret_t       ret_q    [2] [2];
  logic [1:0] gold_gnt;
  logic [1:0] dump_gnt;
  int         streak   [2];

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      gold_rsp[b].gnt    = gold_gnt[b];
      gold_rsp[b].rvalid = ret_q[b][1].valid;
      gold_rsp[b].rdata  = ret_q[b][1].valid ? ret_q[b][1].data : 64'hBAD0_BAD0_BAD0_BAD0;
      dump_rsp[b].gnt    = dump_gnt[b];
      dump_rsp[b].rvalid = 1'b0;
      dump_rsp[b].rdata  = '0;
    end
  end

  always @(negedge clk) begin
    for (int b = 0; b < 2; b++) begin
      automatic bit waiting = dump_req[b].valid || gold_req[b].valid;
      automatic bit steal = ($urandom_range(99) < steal_percent) && (streak[b] < steal_limit);
      dump_gnt[b] <= 1'b0;
      gold_gnt[b] <= 1'b0;
      if (!steal && dump_req[b].valid) dump_gnt[b] <= 1'b1;
      else if (!steal && gold_req[b].valid && gold_blackout == 0) gold_gnt[b] <= 1'b1;
      if (waiting && steal) streak[b] = streak[b] + 1;
      else streak[b] = 0;
    end
    if (gold_blackout > 0) gold_blackout = gold_blackout - 1;
  end

  // Expected dump words by address, in write order
  logic        [63:0]       dump_expect    [int][$];
  // Golden regions of every session since the last reset
  int unsigned              gold_lo        [$];
  int unsigned              gold_hi        [$];

  logic        [ 1:0]       held_gold;
  logic        [ 1:0]       held_dump;
  logic        [ 1:0][10:0] held_gold_addr;
  logic        [ 1:0][10:0] held_dump_addr;
  logic        [ 1:0][63:0] held_dump_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        ret_q[b][0] <= '0;
        ret_q[b][1] <= '0;
      end
      held_gold <= '0;
      held_dump <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        automatic int unsigned gword = 32'({gold_req[b].addr, 1'(b)});
        automatic int unsigned dword = 32'({dump_req[b].addr, 1'(b)});

        ret_q[b][1] <= ret_q[b][0];
        ret_q[b][0] <= '{valid: gold_gnt[b], data: mem[gword]};

        if (gold_req[b].valid && gold_req[b].write) begin
          $error("golden port wrote the store");
          errors++;
        end
        if (dump_req[b].valid && !dump_req[b].write) begin
          $error("dump port read the store");
          errors++;
        end
        if (held_gold[b] && (!gold_req[b].valid || gold_req[b].addr != held_gold_addr[b])) begin
          $error("cycle %0d: golden request on bank %0d changed before its grant", cycle, b);
          errors++;
        end
        if (held_dump[b] && (!dump_req[b].valid || dump_req[b].addr != held_dump_addr[b] ||
                             dump_req[b].wdata != held_dump_data[b])) begin
          $error("cycle %0d: dump request on bank %0d changed before its grant", cycle, b);
          errors++;
        end
        held_gold[b]      <= gold_req[b].valid && !gold_gnt[b];
        held_gold_addr[b] <= gold_req[b].addr;
        held_dump[b]      <= dump_req[b].valid && !dump_gnt[b];
        held_dump_addr[b] <= dump_req[b].addr;
        held_dump_data[b] <= dump_req[b].wdata;

        if (gold_gnt[b]) begin
          automatic bit in_region = 0;
          gold_reads++;
          foreach (gold_lo[r]) in_region |= gword >= gold_lo[r] && gword < gold_hi[r];
          if (!in_region) begin
            $error("cycle %0d: golden read of word %0d outside the golden region", cycle, gword);
            errors++;
          end
        end
        if (dump_gnt[b]) begin
          dump_writes++;
          mem[dword] <= dump_req[b].wdata;
          if (!dump_expect.exists(dword) || dump_expect[dword].size() == 0) begin
            $error("cycle %0d: unexpected dump write of word %0d", cycle, dword);
            errors++;
          end else begin
            automatic logic [63:0] want = dump_expect[dword].pop_front();
            if (want !== dump_req[b].wdata) begin
              $error("cycle %0d: dump word %0d is %h, expected %h", cycle, dword,
                     dump_req[b].wdata, want);
              errors++;
            end
            if (dump_expect[dword].size() == 0) dump_expect.delete(dword);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Session schedule
  // ==========================================================================

  typedef struct {
    bit                 load_start;
    bit                 interval_end;
    logic [INDEX_W-1:0] interval;
    int                 pattern;
    int                 span;
    bit                 slice;
    sig_t               data;
    bit                 last;
  } event_t;

  event_t plan           [$];
  sig_t   signature      [$];
  bit     will_fail      [$];
  int     plan_intervals;

  task automatic add_event(int at, event_t e);
    while (plan.size() <= at) plan.push_back('{default: 0});
    if (e.load_start) begin
      plan[at].load_start   = 1'b1;
      plan[at].interval_end = e.interval_end;
      plan[at].interval     = e.interval;
      plan[at].pattern      = e.pattern;
      plan[at].span         = e.span;
    end
    if (e.slice) begin
      if (plan[at].slice) $fatal(1, "two slices planned in one cycle");
      plan[at].slice = 1'b1;
      plan[at].data  = e.data;
      plan[at].last  = e.last;
    end
  endtask

  function automatic sig_t random_sig();
    sig_t s;
    for (int i = 0; i < MISR_W; i++) s[i] = 1'($urandom_range(1));
    return s;
  endfunction

  // Loads 0 to P, ticks d cycles apart, slices a few cycles after each tick
  task automatic plan_session(int intervals, int length_limit);
    // Short intervals, fast ticks and no slack between loads are favoured,
    // because they bring the next golden request before the last signature
    int   interval_length = ($urandom_range(1) == 0) ? 1 : $urandom_range(2, 3);
    int   patterns = intervals * interval_length;
    int   divider = ($urandom_range(2) == 0) ? 1 : 1 << $urandom_range(1, 3);
    int   latency = $urandom_range(3, 4);
    bit   tight = $urandom_range(3) != 0;
    int   at = $urandom_range(1, 4);
    sig_t m = '0;

    plan.delete();
    signature.delete();
    will_fail.delete();
    plan_intervals = intervals;

    for (int p = 0; p <= patterns; p++) begin
      event_t e = '{default: 0};
      int length = $urandom_range(16, length_limit);
      int first;
      bit end_of_interval = (p > 0) && (p % interval_length == 0 || p == patterns);
      if (p == 0 || p == patterns) length = length * $urandom_range(1, 2);
      e.load_start   = 1'b1;
      e.interval_end = end_of_interval;
      e.interval     = INDEX_W'((p > 0) ? (p - 1) / interval_length : 0);
      e.pattern      = p;
      first          = at + 1 + $urandom_range(0, 2);
      e.span         = first + (length - 1) * divider + latency - at;
      add_event(at, e);
      for (int t = 0; t < length; t++) begin
        if (p > 0) begin
          event_t s = '{default: 0};
          s.slice = 1'b1;
          s.data  = random_sig();
          s.last  = end_of_interval && t == length - 1;
          add_event(first + t * divider + latency, s);
          m = misr_step(m, s.data);
          if (s.last) begin
            signature.push_back(m);
            m = '0;
          end
        end
      end
      at = first + (length - 1) * divider + divider + (tight ? 0 : $urandom_range(0, 10));
    end
    if (signature.size() != intervals) $fatal(1, "plan made %0d signatures", signature.size());
  endtask

  // ==========================================================================
  // Checking
  // ==========================================================================

  int reports_seen;
  int captured;
  int failures_seen;
  int late_goldens;
  int sessions_done;
  int resets;
  bit after_reset;
  int aborts;

  task automatic check_outputs();
    if (report.valid) begin
      if (reports_seen >= captured || reports_seen >= plan_intervals) begin
        $error("cycle %0d: report of interval %0d without a signature", cycle, report.interval);
        errors++;
      end else if (report.interval != INDEX_W'(reports_seen) ||
                   report.fail != will_fail[reports_seen]) begin
        $error("cycle %0d: report interval %0d fail %0d, expected %0d fail %0d", cycle,
               report.interval, report.fail, reports_seen, will_fail[reports_seen]);
        errors++;
      end
      if (report.fail) failures_seen++;
      reports_seen++;
    end

    // Idle means nothing is left to compare or write
    if (idle && (reports_seen != captured || dump_req[0].valid || dump_req[1].valid ||
                 gold_req[0].valid || gold_req[1].valid)) begin
      $error("cycle %0d: idle with work pending", cycle);
      errors++;
    end
  endtask

  task automatic step();
    @(posedge clk);
    #1;
    cycle++;
  endtask

  task automatic settle_and_check();
    #4;
    check_outputs();
  endtask

  // ==========================================================================
  // Session
  // ==========================================================================

  task automatic run_session(int cut);
    int unsigned gold_base;
    int unsigned dump_base;
    int          intervals = $urandom_range(1, (INTERVALS < 12) ? INTERVALS : 12);
    bit          slow = $urandom_range(1) == 0;

    // Session start, checked against what the previous session left, and
    // in the first cycle out of reset after a reset
    if (!after_reset) step();
    after_reset = 0;
    load_ctl = '0;
    load_ctl.session_start = 1'b1;
    settle_and_check();

    if (INTERVALS > 100 && $urandom_range(3) == 0) intervals = INTERVALS;
    plan_session(intervals, slow ? 40 : 20);

    // Disjoint golden and dump regions
    gold_base = $urandom_range(0, STORE_SIZE / 2 - intervals * SIG_WORDS);
    dump_base = $urandom_range(STORE_SIZE / 2, STORE_SIZE - intervals * SIG_WORDS);

    // Goldens, some of them wrong, with noise above MISR_W
    for (int k = 0; k < intervals; k++) begin
      logic [SIG_WORDS*64-1:0] word;
      sig_t golden = signature[k];
      bit fail = $urandom_range(3) == 0;
      for (int w = 0; w < SIG_WORDS; w++) word[64*w+:64] = {$urandom(), $urandom()};
      // A wrong golden differs in one bit, often the first or the last
      if (fail) begin
        case ($urandom_range(
            3
        ))
          0: golden[0] = ~golden[0];
          1: golden[MISR_W-1] = ~golden[MISR_W-1];
          default: golden ^= sig_t'(1) << $urandom_range(MISR_W - 1);
        endcase
      end
      will_fail.push_back(fail);
      word[MISR_W-1:0] = golden;
      for (int w = 0; w < SIG_WORDS; w++) mem[gold_base+k*SIG_WORDS+w] = word[64*w+:64];
    end

    // The shadow configuration is loaded before the start in the block
    cfg = '0;
    cfg.gold_base = STORE_AW'(gold_base);
    cfg.dump_base = STORE_AW'(dump_base);
    cfg.dump_enable = 1'($urandom_range(1));
    gold_lo.push_back(gold_base);
    gold_hi.push_back(gold_base + intervals * SIG_WORDS);
    steal_percent = $urandom_range(0, 60);
    steal_limit   = 3;
    reports_seen  = 0;
    captured      = 0;

    // An early cut lands just after a golden request, so that the next start
    // finds the read still in flight
    if (cut == -2) begin
      int starts[$];
      foreach (plan[i]) if (plan[i].load_start && plan[i].interval_end) starts.push_back(i);
      cut = starts[$urandom_range(starts.size()-1)] + $urandom_range(1, 3);
    end

    foreach (plan[i]) begin
      event_t e = plan[i];
      step();
      load_ctl.session_start = 1'b0;
      load_ctl.load_start    = 1'b0;
      comp_valid             = 1'b0;
      comp_end               = 1'b0;
      comp                   = random_sig();
      if (cut >= 0 && i >= cut) begin
        settle_and_check();
        steal_percent = 70;
        gold_blackout = 0;
        return;
      end
      if (e.load_start) begin
        load_ctl.load_start   = 1'b1;
        load_ctl.pattern      = PATTERN_W'(e.pattern);
        load_ctl.interval_end = e.interval_end;
        load_ctl.interval     = e.interval;
        load_ctl.first_load   = e.pattern == 0;
        // A congested store delays this golden to around its signature
        if (e.interval_end && slow && gold_blackout == 0 && captured == reports_seen &&
            !gold_req[0].valid && !gold_req[1].valid) begin
          gold_blackout = e.span + $urandom_range(0, 8) - 4;
        end
      end
      if (e.slice) begin
        comp_valid = 1'b1;
        comp       = e.data;
        comp_end   = e.last;
      end
      settle_and_check();
      if (e.slice && e.last) begin
        if (cfg.dump_enable) begin
          logic [SIG_WORDS*64-1:0] word = '0;
          word[MISR_W-1:0] = signature[captured];
          for (int w = 0; w < SIG_WORDS; w++) begin
            dump_expect[int'(dump_base+captured*SIG_WORDS+w)].push_back(word[64*w+:64]);
          end
        end
        if (u_dut.gold_have_q != '1) late_goldens++;
        captured++;
      end
    end

    // Drain
    step();
    load_ctl   = '0;
    comp_valid = 1'b0;
    comp_end   = 1'b0;
    settle_and_check();
    for (int i = 0; i < IDLE_LIMIT && !(idle && reports_seen == captured); i++) begin
      step();
      settle_and_check();
    end
    if (reports_seen != intervals) begin
      $error("cycle %0d: %0d of %0d intervals reported", cycle, reports_seen, intervals);
      errors++;
    end
    if (dump_expect.size() != 0) begin
      $error("cycle %0d: %0d dump words not written", cycle, dump_expect.size());
      errors++;
    end
    sessions_done++;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    void'($urandom(SEED));
    foreach (mem[i]) mem[i] = {$urandom(), $urandom()};
    errors        = 0;
    cycle         = 0;
    cfg           = '0;
    load_ctl      = '0;
    comp          = '0;
    comp_valid    = 1'b0;
    comp_end      = 1'b0;
    dump_gnt      = '0;
    gold_gnt      = '0;
    streak[0]     = 0;
    streak[1]     = 0;
    steal_percent = 0;
    steal_limit   = 3;
    gold_blackout = 0;

    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (int s = 0; s < SESSIONS; s++) begin
      automatic int kind = $urandom_range(9);
      if (kind < 2) begin
        // Reset in mid-traffic
        run_session($urandom_range(10, 300));
        @(negedge clk);
        #2 rst_n = 1'b0;
        dump_expect.delete();
        gold_lo.delete();
        gold_hi.delete();
        step();
        step();
        #1 rst_n = 1'b1;
        captured     = 0;
        reports_seen = 0;
        resets++;
        after_reset = 1;
      end else if (kind < 4) begin
        // Abort: the next session starts with work possibly in flight
        run_session(($urandom_range(1) == 0) ? -2 : $urandom_range(10, 300));
        for (int i = $urandom_range(0, 6); i > 0; i--) begin
          step();
          settle_and_check();
        end
        aborts++;
      end else begin
        run_session(-1);
      end
    end

    $display("sessions %0d, aborts %0d, resets %0d, failures %0d, late goldens %0d", sessions_done,
             aborts, resets, failures_seen, late_goldens);
    $display("golden reads %0d, dump writes %0d", gold_reads, dump_writes);

    if (sessions_done < 5 || failures_seen == 0 || dump_writes == 0 || gold_reads == 0) errors++;
    if (resets == 0 || aborts == 0 || late_goldens == 0) errors++;

    if (errors == 0) begin
      $display("PASS amb_misr_%0d_%0d", MISR_W, INTERVALS);
      $finish;
    end else begin
      $display("FAIL amb_misr_%0d_%0d (%0d errors)", MISR_W, INTERVALS, errors);
      $fatal(1, "amb_misr unit test failed");
    end
  end

  initial begin
    #100ms;
    $display("FAIL amb_misr_%0d_%0d (timeout)", MISR_W, INTERVALS);
    $fatal(1, "amb_misr unit test timed out");
  end

endmodule
