// ============================================================================
// amb_top_tests.sv : top-level test bodies, included in amb_tb_top
// ============================================================================

// ============================================================================
// Session configurations
// ============================================================================

localparam int unsigned BASE_LENGTH = LONGEST < 16 ? 16 : LONGEST;

function automatic void place_or_fail(amb_session_cfg session);
  if (!session.place_regions()) tb_error($sformatf("store too small for [%s]", session.describe()));
endfunction

// Short-length loads that fill every chain, X chains masked
function automatic amb_session_cfg base_cfg(int unsigned intervals, int unsigned interval_length);
  amb_session_cfg session = new();
  session.length             = BASE_LENGTH;
  session.intervals          = intervals;
  session.interval_length    = interval_length;
  session.static_mask_enable = 1;
  session.static_mask        = X_CHAINS;
  session.dump_enable        = 1;
  session.settle             = 2;
  session.dead               = 1;
  session.gap                = 1;
  session.seed_count         = 1;
  session.fill_seeds(rng);
  place_or_fail(session);
  return session;
endfunction

function automatic void set_k(amb_session_cfg session, int unsigned k);
  foreach (session.k[g]) session.k[g] = k;
endfunction

function automatic void set_seeds(amb_session_cfg session, int unsigned count, int unsigned period);
  session.seed_count    = count;
  session.reseed_period = period;
  session.fill_seeds(rng);
  place_or_fail(session);
endfunction

// Key-on programming: k = 1, a fifth of the chains held, reseeding, LOC staggered
function automatic amb_session_cfg keyon_cfg(int unsigned intervals, int unsigned interval_length,
                                             int unsigned divider);
  amb_session_cfg session = base_cfg(intervals, interval_length);
  set_k(session, 1);
  session.divider      = 2'(divider);
  session.hold         = CHAINS / 5;
  session.stride       = CHAINS > 8 ? 7 : 3;
  session.double_pulse = 1;
  session.stagger      = 1;
  set_seeds(session, SEEDS < 4 ? SEEDS : 4, 16);
  return session;
endfunction

// ============================================================================
// Status helpers
// ============================================================================

task automatic read_error_log(output int unsigned count, output bit [31:0] entries[ERR_DEPTH]);
  bit [31:0] value;
  apb.read_ok(REG_ERR_STATUS, value);
  count = value[3:0];
  for (int unsigned i = 0; i < ERR_DEPTH; i++) apb.read_ok(16'(REG_ERR_LOG0 + 4 * i), entries[i]);
endtask

// Some entry holds the code (and the detail, when not negative, or a detail
// from detail to detail_high when that is given)
task automatic expect_logged(err_code_e code, int detail = -1, int source = -1, int detail_high = -1);
  int unsigned count;
  bit [31:0]   entries[ERR_DEPTH];
  bit          found = 0;
  int          highest = detail_high < 0 ? detail : detail_high;
  read_error_log(count, entries);
  for (int unsigned i = 0; i < count && i < ERR_DEPTH; i++) begin
    if (entries[i][7:0] == code &&
        (detail < 0 || (int'(entries[i][31:16]) >= detail && int'(entries[i][31:16]) <= highest)) &&
        (source < 0 || entries[i][10:8] == source)) begin
      found = 1;
    end
  end
  if (!found) begin
    string text = "";
    for (int unsigned i = 0; i < count && i < ERR_DEPTH; i++) text = {text, $sformatf(" %08h", entries[i])};
    tb_error($sformatf("error log lacks code %02h detail %0d%s source %0d, holds%s", code, detail,
                       highest != detail ? $sformatf(" to %0d", highest) : "", source, text));
  end
endtask

// Error log as the specification keeps it: the first eight errors since the
// last clear, then only the overflow flag
log_list_t log_stored;
bit        log_overflow;

function automatic void log_forget();
  log_stored.delete();
  log_overflow = 0;
endfunction

function automatic void log_expect(int code, int detail, source_e source);
  if (log_stored.size() < ERR_DEPTH) log_stored.push_back('{code, detail, int'(source)});
  else log_overflow = 1;
endfunction

// ERR_STATUS and every entry against the expected log; entries past the
// count read zero, and a negative detail is not compared
task automatic check_error_log(string when);
  bit [31:0] value;
  bit [31:0] entry;
  apb.read_ok(REG_ERR_STATUS, value);
  tb_note($sformatf("%s: ERR_STATUS %08h", when, value));
  if (value != {27'd0, log_overflow, 4'(log_stored.size())}) begin
    tb_error($sformatf("%s: ERR_STATUS %08h, expected %0d entries and overflow %0b", when, value,
                       log_stored.size(), log_overflow));
  end
  for (int unsigned i = 0; i < ERR_DEPTH; i++) begin
    apb.read_ok(16'(REG_ERR_LOG0 + 4 * i), entry);
    if (i >= log_stored.size()) begin
      if (entry != 0) tb_error($sformatf("%s: ERR_LOG%0d %08h past the last entry", when, i, entry));
    end else if (entry[7:0] != log_stored[i].code || entry[10:8] != log_stored[i].source ||
                 entry[15:11] != 0 ||
                 (log_stored[i].detail >= 0 && int'(entry[31:16]) != log_stored[i].detail)) begin
      tb_error($sformatf("%s: ERR_LOG%0d %08h, expected code %02h source %0d detail %0d", when, i,
                         entry, log_stored[i].code, log_stored[i].source, log_stored[i].detail));
    end
  end
endtask

// Ports of the refused requests that fill the log, starts first, then bisect requests
localparam int unsigned REFUSED_COUNT = 7;
localparam int unsigned REFUSED_STARTS = 4;
localparam source_e REFUSED_SOURCES[REFUSED_COUNT] = '{SRC_APB, SRC_SM, SRC_TDR, SRC_IJTAG, SRC_APB,
                                                        SRC_TDR, SRC_IJTAG};

// A start or bisect request that the block must refuse, from one port
task automatic refused_request(source_e source, bit bisect);
  bit [31:0] command = bisect ? 32'h8 : 32'h1;
  longint    request_cycle;
  case (source)
    SRC_SM:    sm_pulse_start(request_cycle);
    SRC_TDR:   tdr_write(REG_CTRL, command, request_cycle);
    SRC_IJTAG: ijtag_write(REG_CTRL, command);
    default:   apb.write_ok(REG_CTRL, command);
  endcase

  // The TDR command reaches the sequencer a few cycles after Update-DR
  wait_cycles(24);
endtask

task automatic clear_results();
  apb.write_ok(REG_CTRL, 32'h4);
  apb.write_ok(REG_IRQ_STATUS, 32'hF);
endtask

task automatic wait_cycles(int unsigned cycles);
  repeat (cycles) @(negedge clk);
endtask

// Returns just after the falling edge of the first tick at or past the point
task automatic wait_load(int load, int index = 0);
  do begin
    @(negedge clk);
    #1;
  end while (!(sb_load > load || (sb_load == load && sb_index >= index)) && sm_busy);
endtask

task automatic wait_idle(longint limit, output longint idle_cycle);
  longint deadline = cycle + limit;
  while (sm_busy && cycle < deadline) @(negedge clk);
  idle_cycle = cycle;
  if (sm_busy) tb_error($sformatf("still busy %0d cycles later", limit));
endtask

// Result of a session that ended early, from the model's intervals
task automatic check_early_result(source_e source);
  outcome_t outcome = expected_result(1);
  check_result(outcome, source);
  if (sb_mismatches > 0) tb_error($sformatf("%0d ticks differ from the model", sb_mismatches));
endtask

// The TDR source has its own tests, so its slow scans stay out of the others
function automatic source_e pick_source();
  return rng.chance(50) ? SRC_SM : SRC_APB;
endfunction

// ============================================================================
// Sessions that end normally
// ============================================================================

task automatic test_smoke();
  amb_session_cfg session = base_cfg(1, 4);
  session.hold   = CHAINS / 8;
  session.stride = 1;
  max_cycles = 200_000;
  run_session(session);
endtask

// Overhead per boundary for every shift divider
task automatic test_keyon_short();
  max_cycles = 2_000_000;
  for (int unsigned divider = 0; divider < 4; divider++) begin
    amb_session_cfg session = keyon_cfg(INTERVALS < 8 ? INTERVALS : 8, 8, divider);
    run_session(session, divider == 0 ? SRC_SM : SRC_APB);
    report_overhead(divider);
  end
endtask

task automatic report_overhead(int unsigned divider);
  int unsigned at_two = 0;
  int          total = 0;
  foreach (checkers.overhead[i]) begin
    total += checkers.overhead[i];
    if (checkers.overhead[i] == 2) at_two++;
  end
  tb_note($sformatf("overhead d=%0d: %0d boundaries, max %0d, mean %.2f, %0d at 2 cycles",
                    1 << divider, checkers.overhead.size(), checkers.max_overhead(),
                    checkers.overhead.size() ? real'(total) / checkers.overhead.size() : 0.0,
                    at_two));
  if (checkers.max_overhead() > 6) begin
    tb_error($sformatf("per-pattern overhead %0d cycles at d=%0d, the limit is 6",
                       checkers.max_overhead(), 1 << divider));
  end
endtask

// Use case 1 at full length
task automatic test_keyon_full();
  int unsigned    intervals = INTERVALS < 64 ? INTERVALS : 64;
  amb_session_cfg session = keyon_cfg(intervals, 4096 / intervals, 0);
  set_seeds(session, SEEDS < 16 ? SEEDS : 16, 256);
  max_cycles = 20_000_000;
  run_session(session, SRC_SM);
  report_overhead(0);
  tb_note($sformatf("%0d patterns, %0d ticks checked, %0d intervals", session.patterns(), sb_ticks,
                    session.intervals));
endtask

task automatic test_rand_cfg();
  amb_session_cfg session = new();
  int unsigned    sessions = 3;
  void'($value$plusargs("SESSIONS=%d", sessions));
  max_cycles = 5_000_000;
  for (int unsigned n = 0; n < sessions; n++) begin
    session.randomize_session(rng, X_CHAINS, BASE_LENGTH, 40);
    tb_note(session.describe());
    run_session(session, pick_source());
  end
endtask

// Masks on every pattern with stride 1
task automatic test_mask_every_pattern();
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 5);
  set_k(session, 2);
  session.hold   = CHAINS / 4;
  session.stride = 1;
  session.pattern_mask_enable = 1;
  for (int unsigned p = 0; p < session.patterns(); p++) begin
    session.pmask_pattern.push_back(p);
    session.pmask_value.push_back(rng.chain_bits(25));
  end
  place_or_fail(session);
  max_cycles = 1_000_000;
  run_session(session);
endtask

// k = 4 back to back: the second session must match from its first bit
task automatic test_back_to_back();
  max_cycles = 1_000_000;
  for (int unsigned n = 0; n < 3; n++) begin
    amb_session_cfg session = base_cfg(2, 3);
    set_k(session, 4);
    session.hold   = n == 1 ? CHAINS / 2 : 0;
    session.stride = 3;
    run_session(session, pick_source());
  end
endtask

// ============================================================================
// Corner cases
// ============================================================================

task automatic test_reseed_last();
  amb_session_cfg session = base_cfg(INTERVALS < 3 ? INTERVALS : 3, 4);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 3);
  session.hold   = CHAINS / 4;
  session.stride = 5 % CHAINS;
  max_cycles = 1_000_000;
  run_session(session);
endtask

task automatic test_hold_extremes();
  max_cycles = 1_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = base_cfg(2, 4);
    session.hold   = n == 0 ? 0 : CHAINS / 2;
    session.stride = CHAINS / 2 - 1 > 0 ? CHAINS / 2 - 1 : 1;
    run_session(session);
  end
endtask

// The longest unmasked chain falls inside the CSR set
task automatic test_longest_held();
  amb_session_cfg session = base_cfg(2, 4);
  int             longest_chain = -1;
  for (int unsigned c = 0; c < CHAINS; c++) begin
    if (!X_CHAINS[c] && amb_cut_pkg::chain_length(CHAINS, LANES, c) == LONGEST && longest_chain < 0) begin
      longest_chain = c;
    end
  end
  if (longest_chain < 0) begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      if (!X_CHAINS[c] && (longest_chain < 0 || amb_cut_pkg::chain_length(CHAINS, LANES, c) >
                           amb_cut_pkg::chain_length(CHAINS, LANES, longest_chain))) begin
        longest_chain = c;
      end
    end
  end

  // csr(1) covers chains 0 to H-1, so stride 1 reaches the chain within its index
  session.length = amb_cut_pkg::chain_length(CHAINS, LANES, longest_chain) < 16 ? 16 :
                   amb_cut_pkg::chain_length(CHAINS, LANES, longest_chain);
  session.hold   = CHAINS / 2;
  session.stride = 1;
  session.interval_length = (longest_chain + 2) / 2 + 2;
  place_or_fail(session);
  tb_note($sformatf("chain %0d of length %0d held", longest_chain,
                    amb_cut_pkg::chain_length(CHAINS, LANES, longest_chain)));
  max_cycles = 2_000_000;
  held_chain = longest_chain;
  held_seen  = 0;
  run_session(session);
  if (!held_seen) tb_error($sformatf("chain %0d was never held", longest_chain));
endtask


// ============================================================================
// Abort
// ============================================================================

// Abort at a random cycle of the pattern loop from a random source
task automatic test_abort_random();
  max_cycles = 3_000_000;
  for (int unsigned n = 0; n < 4; n++) begin
    amb_session_cfg session = keyon_cfg(2, 4, rng.below(3));
    session.double_pulse = rng.chance(70);
    abort_in_loop(session, pick_source(), 0);
  end

  // A full session after the aborts matches from its first bit
  clear_results();
  run_session(keyon_cfg(2, 4, 0));
endtask

// Abort raised in the first cycle of a double pulse
task automatic test_abort_double_pulse();
  max_cycles = 2_000_000;
  for (int unsigned n = 0; n < 3; n++) begin
    amb_session_cfg session = keyon_cfg(2, 4, 0);
    session.double_pulse = 1;
    session.stagger      = n != 0;
    abort_in_loop(session, SRC_SM, 1);
  end
endtask

// Abort after isolation, with the checks every such abort must meet. No
// abort is made when the session has already left the loop.
task automatic abort_checked(amb_session_cfg session, source_e start_source,
                             source_e abort_source, string where, output longint latency,
                             output bit aborted);
  longint abort_cycle;
  longint idle_cycle;
  bit     posted;
  aborted = 0;
  latency = 0;
  if (!sm_busy || !isolate) begin
    tb_note("session already past the loop, abort skipped");
    wait_result(session_limit(session), posted);
    return;
  end
  abort_session(abort_source, abort_cycle);
  wait_idle(200, idle_cycle);
  latency = idle_cycle - abort_cycle;
  if (latency > 64) begin
    tb_error($sformatf("idle %0d cycles after the abort request in the %s, limit 64", latency,
                       where));
  end
  if (|capture_en) tb_error("capture enable left asserted after the abort");
  wait_result(100, posted);
  check_early_result(start_source);
  expect_logged(ERR_ABORT, abort_source);
  if (bench.tile.reset_requests != 1) tb_error("the abort after isolation did not reset the tile");
  aborted = 1;
endtask

task automatic abort_in_loop(amb_session_cfg session, source_e abort_source, bit at_pulse);
  longint      request_cycle;
  longint      latency;
  source_e     start_source = pick_source();
  bit          aborted;
  int          target_load;

  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  prepare_session(session);
  start_session(start_source, request_cycle);
  target_load = rng.range(0, session.patterns() - 1);
  wait_load(target_load, rng.below(session.length));
  if (at_pulse) begin
    while (!(|capture_en) && sm_busy) @(negedge clk);
  end else begin
    wait_cycles(rng.below(session.window() + 4));
  end
  abort_checked(session, start_source, abort_source, $sformatf("load %0d", sb_load), latency,
                aborted);
  if (aborted) begin
    tb_note($sformatf("abort from source %0d at load %0d, idle after %0d cycles", abort_source,
                      sb_load, latency));
  end
endtask

// Abort in the final unload: incomplete, never pass
task automatic test_abort_final_unload();
  amb_session_cfg session = keyon_cfg(2, 3, 0);
  longint         request_cycle;
  longint         abort_cycle;
  bit             posted;
  max_cycles = 1_000_000;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_load(session.patterns(), session.length / 2);
  abort_session(SRC_SM, abort_cycle);
  wait_result(400, posted);
  if (sm_pass) tb_error("abort in the final unload posted pass");
  check_early_result(SRC_APB);

  // In the post-test reset the abort is ignored
  session = keyon_cfg(2, 3, 0);
  clear_results();
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  while (!tile_reset_req && sm_busy) @(negedge clk);
  sm_abort_ignored(abort_cycle);
endtask

// An sm_abort_i request that the session started from APB ignores: the
// session completes with the model's result
task automatic sm_abort_ignored(output longint abort_cycle);
  bit posted;
  abort_session(SRC_SM, abort_cycle);
  checkers.quiet_from = -1;
  wait_result(400, posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
endtask

// Abort while waiting for each handshake: no tile reset, requests complete later
task automatic test_abort_handshake();
  max_cycles = 1_000_000;
  for (int unsigned wait_step = 0; wait_step < 2; wait_step++) begin
    amb_session_cfg session = base_cfg(1, 2);
    longint         request_cycle;
    longint         abort_cycle;
    longint         idle_cycle;
    bit             posted;
    prepare_session(session);
    pmu.hold_off          = wait_step == 0;
    bench.tile.withhold_quiesce = wait_step == 1;
    start_session(pick_source(), request_cycle);
    if (wait_step == 0) wait (pwr_req);
    else wait (quiesce_req);
    wait_cycles(rng.range(2, 30));
    abort_session(pick_source(), abort_cycle);
    wait_result(400, posted);
    wait_idle(100, idle_cycle);
    wait_cycles(50);
    if (wait_step == 0 && !pwr_req) tb_error("pwr_req_o withdrawn before the grant");
    if (wait_step == 1 && !quiesce_req) tb_error("quiesce_req_o withdrawn before the acknowledge");
    if (bench.tile.reset_requests != 0 || bench.tile.isolations != 0) begin
      tb_error("abort before isolation touched the tile");
    end
    if (sm_pass || sm_fail || !sm_error) tb_error("abort before isolation did not post incomplete");
    expect_logged(ERR_ABORT);

    // The handshake completes in the background once the tile answers
    pmu.hold_off          = 0;
    bench.tile.withhold_quiesce = 0;
    wait_cycles(100);
    if (pwr_req || quiesce_req) tb_error("requests still high after their acknowledges");
    if (bench.tile.reset_requests != 0) tb_error("tile_reset_req_o rose after an abort before isolation");
    clear_results();
  end

  // A normal session afterwards
  run_session(base_cfg(1, 2));
endtask

// ============================================================================
// Results, clear and faults
// ============================================================================

// Wrong golden for interval 0, clear written after it failed
task automatic test_clear_mid_session();
  amb_session_cfg session = base_cfg(INTERVALS < 3 ? INTERVALS : 3, 3);
  longint         request_cycle;
  bit [31:0]      value;
  max_cycles = 1_000_000;
  prepare_session(session);
  golden[0][0] = ~golden[0][0];
  store.put_sig(session.gold_base, 0, golden[0]);
  apb.store_write(session.gold_base, store.words[session.gold_base]);
  start_session(SRC_APB, request_cycle);
  do apb.read_ok(REG_FAIL_INTERVAL, value); while (!value[31] && sm_busy);
  if (!sm_busy) tb_error("session ended before the clear could be written");
  apb.write_ok(REG_CTRL, 32'h4);
  finish_session(SRC_APB);
  if (!sm_fail) tb_error("clear in mid-session removed the fail");
endtask

// Stuck-at on a CUT flop of an observed chain
localparam int unsigned FAULT_CHAIN = (CHAINS / 2) ^ (X_CHAINS[CHAINS/2] ? 1 : 0);
localparam int unsigned FAULT_FLOP = amb_cut_pkg::chain_cell_flop(CHAINS, LANES, FAULT_CHAIN, 0);

task automatic test_fault_stuck();
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 3);
  longint         request_cycle;
  bit             posted;
  outcome_t        outcome;
  max_cycles = 1_000_000;
  prepare_session(session);
  force bench.cut.next[FAULT_FLOP] = 1'b1;
  start_session(SRC_SM, request_cycle);
  wait_result(session_limit(session), posted);
  release bench.cut.next[FAULT_FLOP];
  outcome = expected_result(0);
  tb_note($sformatf("stuck-at 1 on the capture input of flop %0d, chain %0d: first failing interval %0d", FAULT_FLOP,
                    FAULT_CHAIN, outcome.fail_interval));
  if (outcome.fail_interval < 0) tb_error("the stuck-at fault was not detected by the model");
  check_result(outcome, SRC_SM);
endtask

// One wrong bit in the last slice of an interval's last pattern
task automatic test_fault_last_slice();
  amb_session_cfg session = base_cfg(INTERVALS < 3 ? INTERVALS : 3, 3);
  longint         request_cycle;
  bit             posted;
  outcome_t        outcome;
  int unsigned    target = session.intervals > 1 ? 1 : 0;
  int unsigned    load = (target + 1) * session.interval_length;
  int unsigned    flip_chain = 0;
  session.hold   = CHAINS / 4;
  session.stride = 1;
  place_or_fail(session);
  max_cycles = 1_000_000;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);

  // From the tick before the last one, flip one shifting chain in the last tick alone
  wait_load(load, session.length - 2);
  if (sb_load != int'(load) || sb_index != int'(session.length) - 2) begin
    tb_error($sformatf("missed the tick before the last of load %0d", load));
  end
  for (int unsigned c = 0; c < CHAINS; c++) begin
    if (chain_shift_en[c] && !session.static_mask[c]) begin
      flip_chain = c;
      break;
    end
  end
  repeat (session.shift_period()) @(posedge clk);
  #1;
  fault_flip[flip_chain] = 1'b1;
  @(posedge clk);
  #1;
  fault_flip = '0;
  wait_result(session_limit(session), posted);
  outcome = expected_result(0);
  if (outcome.fail_interval != int'(target)) begin
    tb_error($sformatf("model places the flipped bit in interval %0d, expected %0d",
                       outcome.fail_interval, target));
  end
  tb_note($sformatf("bit of chain %0d flipped in the last tick of load %0d", flip_chain, load));
  check_result(outcome, SRC_APB);
endtask

// ============================================================================
// Configuration check
// ============================================================================

// Breaks exactly one check of the table
function automatic amb_session_cfg broken_cfg(int unsigned code);
  amb_session_cfg session = base_cfg(2, 2);
  session.hold   = 1;
  session.stride = 1;
  case (code)
    0: session.length = 15;
    1: session.hold = CHAINS / 2 + 1;
    2: session.stride = 0;
    3: session.k[GROUPS-1] = 5;
    4: session.interval_length = 0;
    5: session.intervals = INTERVALS + 1;
    6: session.seed_count = SEEDS + 1;
    7: session.seed_base = STORE_WORDS - SW * session.seed_count + 1;
    8: session.gold_base = STORE_WORDS - MW * session.intervals + 1;
    9: session.dump_base = STORE_WORDS - MW * session.intervals + 1;
    10: session.smask_base = STORE_WORDS - CW + 1;
    11: begin
      session.pattern_mask_enable = 1;
      session.pmask_count = 1;
      session.pmask_base  = STORE_WORDS - CW;
    end
    12: session.settle = 0;
    13: session.group_enable = 8'(~((1 << GROUPS) - 1));
    14: session.poly[PRPG_W-1] = 1'b0;
    15: begin
      session.topup    = 1;
      session.channels = 0;
    end
    16: begin
      session.topup             = 1;
      session.channels          = 1;
      session.stream_from_store = 1;
      session.stream_words      = 0;
    end
    17: begin
      session.topup             = 1;
      session.channels          = 1;
      session.stream_from_store = 1;
      session.dump_enable       = 1;
      session.stream_base       = session.dump_base + session.intervals * MW - 1;
      session.stream_words      = 2;
    end
    CHECK_PWR_UNITS: session.pwr_units = 0;
    default: ;
  endcase
  return session;
endfunction

task automatic test_config_errors();
  max_cycles = 2_000_000;
  for (int unsigned code = 0; code <= CHECK_PWR_UNITS; code++) begin
    amb_session_cfg session = broken_cfg(code);
    longint         request_cycle;
    bit             posted;
    int             model_code;
    source_e        source = pick_source();

    // Fields too wide for their register cannot be broken this way, and
    // codes 18 to 22 have tests of their own
    if (code > 17 && code < CHECK_PWR_UNITS) continue;
    if (code == 5 && INTERVALS >= 511) continue;
    if (code == 6 && SEEDS >= 511) continue;
    if (code == 10 && STORE_WORDS - CW + 1 > 4095) continue;
    clear_results();
    prepare_session(session, 0);
    model_code = run_model.config_check();
    if (model_code != int'(code)) begin
      tb_error($sformatf("testbench meant to break check %0d, the model finds %0d", code, model_code));
      continue;
    end
    golden.delete();
    pmu.requests = 0;
    bench.tile.clear_counts();
    start_session(source, request_cycle);
    wait_result(2000, posted);
    if (pmu.requests != 0 || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
      tb_error($sformatf("check %0d: a request reached the ports", code));
    end
    check_result(expected_result(1), source);
    expect_logged(ERR_CONFIG, code);
  end
endtask

// ============================================================================
// Starts that meet a session
// ============================================================================

// Every pair of sources, the pairs with the TDR on their own
task automatic test_start_busy(bit with_tdr);
  max_cycles = 2_000_000;
  for (int unsigned first = 1; first <= 3; first++) begin
    for (int unsigned second = 1; second <= 3; second++) begin
      // A TDR scan takes about 600 cycles, so the session must outlast it
      amb_session_cfg session = base_cfg(1, with_tdr ? 40 : 3);
      longint         request_cycle;
      longint         second_cycle;
      int unsigned    pulses;
      bit             posted;
      bit [31:0]      value;
      if ((first == SRC_TDR || second == SRC_TDR) != with_tdr) continue;
      clear_results();
      prepare_session(session);
      start_session(source_e'(first), request_cycle);
      wait_load(1);
      pulses = refused_pulses;
      case (source_e'(second))
        SRC_SM:  sm_pulse_start(second_cycle);
        SRC_TDR: tdr_write(REG_CTRL, 32'h1, second_cycle);
        default: apb.write_ok(REG_CTRL, 32'h1);
      endcase
      // The TDR command reaches the sequencer a few cycles after Update-DR
      wait_cycles(second == SRC_TDR ? 24 : 4);
      if (refused_pulses - pulses != (second == SRC_SM)) begin
        tb_error($sformatf("%0d sm_refused_o pulses for a refused start from source %0d",
                           refused_pulses - pulses, second));
      end
      apb.read_ok(REG_IRQ_STATUS, value);
      if (!value[IRQ_REFUSED]) tb_error("refused interrupt bit not set");
      expect_logged(ERR_START_REFUSED, -1, second);
      wait_result(session_limit(session), posted);
      check_result(expected_result(0), source_e'(first));
      check_complete_session();
    end
  end
endtask

// ============================================================================
// Resets
// ============================================================================

task automatic block_reset(int unsigned cycles);
  apply_reset(cycles);
  run_model.reset();
  gold_model.reset();
  sb_active = 0;
  checkers.window_checks = 0;
  checkers.quiet_from = -1;
  tester.disarm();
endtask

// Registers at reset values and the store kept
task automatic check_after_reset(amb_session_cfg session);
  bit [31:0] value;
  word_t     word;
  apb.read_ok(REG_STATUS, value);
  if (value != 0) tb_error($sformatf("STATUS %08h after reset", value));
  apb.read_ok(REG_MODE, value);
  if (value != 32'((1 << GROUPS) - 1) << 16) tb_error($sformatf("MODE %08h after reset", value));
  apb.read_ok(REG_LENGTH, value);
  if (value != 16) tb_error($sformatf("LENGTH %08h after reset", value));
  apb.read_ok(REG_CAPTURE, value);
  if (value != 32'h112) tb_error($sformatf("CAPTURE %08h after reset", value));
  apb.read_ok(REG_ERR_STATUS, value);
  if (value != 0) tb_error($sformatf("ERR_STATUS %08h after reset", value));
  apb.store_read(session.seed_base, word);
  if (word != store.words[session.seed_base]) tb_error("store lost a seed word through rst_ni");
endtask

task automatic test_reset_mid_session();
  max_cycles = 2_000_000;
  for (int unsigned n = 0; n < 3; n++) begin
    amb_session_cfg session = keyon_cfg(2, 3, rng.below(2));
    longint         request_cycle;
    prepare_session(session);
    start_session(pick_source(), request_cycle);
    wait_load(rng.below(session.patterns()), rng.below(session.length));
    wait_cycles(rng.below(20));
    block_reset(rng.range(1, 5));
    @(negedge clk);
    check_after_reset(session);
  end
  run_session(keyon_cfg(2, 3, 0));
endtask

// Acknowledges still high when rst_ni rises are handshakes in progress
task automatic test_reset_ack_pending();
  max_cycles = 2_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = keyon_cfg(2, 3, 0);
    longint         request_cycle;
    bench.tile.release_delay = 400;
    pmu.release_delay  = 400;
    prepare_session(session);
    start_session(pick_source(), request_cycle);
    wait_load(rng.below(session.patterns()), rng.below(session.length));
    block_reset(2);
    @(negedge clk);
    if (!pwr_grant || !quiesce_ack) tb_error("acknowledges fell before the reset test could use them");

    // The checkers flag a request that rises while its acknowledge is high
    session = keyon_cfg(2, 3, 0);
    run_session(session, SRC_SM);
  end
  bench.tile.release_delay = 0;
  pmu.release_delay  = 0;
endtask

// rst_ni in the access phase, then an access in the first cycle after it
task automatic test_reset_mid_apb();
  bit [31:0] value;
  max_cycles = 500_000;
  for (int unsigned n = 0; n < 4; n++) begin
    fork
      begin
        bit slverr;
        apb.write(REG_LENGTH, 32'd40 + n, slverr);
      end
      begin
        @(negedge clk);
        @(negedge clk);
        wait_cycles(n % 2);
        block_reset(2);
      end
    join
    apb.idle();
    apb.idle_max = 0;

    // First access right after the release
    wait (rst_n);
    apb.read_ok(REG_ID, value);
    if (value != SPEC_ID) tb_error($sformatf("ID %08h in the first access after reset", value));
    apb.read_ok(REG_LENGTH, value);
    if (value != 16) tb_error($sformatf("LENGTH %0d, the write in reset took effect", value));
    apb.write_ok(REG_LENGTH, 32'd33);
    apb.read_ok(REG_LENGTH, value);
    if (value != 33) tb_error($sformatf("LENGTH %0d after a write", value));
  end
  run_session(base_cfg(1, 2));
endtask

// ============================================================================
// Bus rules
// ============================================================================

task automatic test_apb_rules();
  amb_session_cfg session = base_cfg(2, 4);
  longint         request_cycle;
  bit [31:0]      value;
  bit             slverr;
  apb_result_t    result;
  word_t          word;
  max_cycles = 1_000_000;

  // Idle: strobes, read-only and unmapped addresses
  apb.access(1'b1, 16'(STORE_WINDOW + 8 * (STORE_WORDS - 1)), 32'h1234_5678, 4'b0111, result);
  if (!result.slverr) tb_error("store write with partial strobes completed");
  apb.write_err(REG_ID, 32'h1);
  apb.write_err(REG_STATUS, 32'h1);
  apb.write_err(REG_BUILD3, 32'h1);
  apb.write_err(REG_BISECT_STATUS, 32'h1);
  apb.write_err(REG_BISECT_PATTERN, 32'h1);
  apb.write_err(16'(REG_BISECT_SIG0 + 12), 32'h1);
  apb.read(16'h0074, value, slverr);
  if (!slverr) tb_error("read of an unmapped address completed");
  apb.read_ok(REG_BUILD0, value);
  if (value != {16'(MAX_LEN), 16'(CHAINS)}) tb_error($sformatf("BUILD0 %08h", value));
  apb.read_ok(REG_BUILD1, value);
  if (value != {7'd0, 5'(CHANNELS), 4'(GROUPS), 8'(MISR_W), 8'(PRPG_W)}) begin
    tb_error($sformatf("BUILD1 %08h", value));
  end

  // In a session: store and programming registers locked, CTRL and IRQ open
  apb.idle_max = 3;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_load(1);
  apb.write_err(16'(STORE_WINDOW + 8 * session.seed_base), 32'hFFFF_FFFF);
  apb.write_err(REG_LENGTH, 32'd99);
  apb.write_err(REG_POLY0, 32'h0);
  apb.write_err(REG_TP_PHASES, 32'h2);
  apb.write_err(REG_POWER, 32'h2);
  apb.write_err(16'(REG_TP_OBS0 + 4), 32'h1);
  apb.write_err(REG_BISECT, 32'h1);
  apb.write_err(REG_BISECT_BASE, 32'h1);
  apb.write_ok(REG_IRQ_ENABLE, 32'hF);
  apb.read_ok(REG_LENGTH, value);
  if (value != session.length) tb_error($sformatf("LENGTH %0d after a locked write", value));
  apb.store_read(session.seed_base, word);
  if (word != store.words[session.seed_base]) tb_error("store word changed by a refused write");
  while (sm_busy) begin
    apb.read_ok(REG_PROGRESS, value);
    apb.store_read(rng.below(STORE_WORDS), word);
  end
  finish_session(SRC_APB);
  check_complete_session();
  if (!irq) tb_error("irq_o low with done enabled and set");
  apb.write_ok(REG_IRQ_STATUS, 32'hF);
  wait_cycles(3);
  if (irq) tb_error("irq_o high after IRQ_STATUS was cleared");
endtask

// ============================================================================
// Handshake timeouts and the power grant
// ============================================================================

task automatic test_reset_timeout();
  amb_session_cfg session = base_cfg(1, 2);
  longint         request_cycle;
  bit             posted;
  bit [31:0]      value;
  longint         second_cycle;
  max_cycles = 1_000_000;
  session.reset_timeout = 4;
  prepare_session(session);
  bench.tile.withhold_reset = 1;
  start_session(SRC_APB, request_cycle);
  wait_result(session_limit(session), posted);
  apb.read_ok(REG_STATUS, value);
  if (value[3:2] != RESULT_INCOMPLETE || !value[6]) begin
    tb_error($sformatf("STATUS %08h after a tile-reset timeout, expected incomplete and halted", value));
  end
  if (!isolate || !tile_reset_req) tb_error("isolate_o or tile_reset_req_o dropped in the halt");
  expect_logged(ERR_RESET_TIMEOUT);

  // Locked while halted, a start is refused, clear restarts the wait
  apb.write_err(REG_LENGTH, 32'd20);
  sm_pulse_start(second_cycle);
  wait_cycles(4);
  expect_logged(ERR_START_REFUSED, -1, SRC_SM);
  apb.write_ok(REG_CTRL, 32'h4);
  wait_cycles(40);
  if (!isolate) tb_error("isolate_o fell without the acknowledge");
  bench.tile.withhold_reset = 0;
  wait_cycles(100);
  if (isolate || tile_reset_req || sm_busy) tb_error("the acknowledge did not release the halt");
  if (done_rises != session_rises + 1) tb_error("a second result was posted after the halt");
  apb.read_ok(REG_STATUS, value);
  if (value[3:2] != RESULT_INCOMPLETE) tb_error("the halt release changed the result");
endtask

// Power and quiesce timeouts, then a start that finds the handshake busy
task automatic test_handshake_race();
  max_cycles = 1_000_000;
  for (int unsigned step = 0; step < 2; step++) begin
    amb_session_cfg session = base_cfg(1, 2);
    longint         request_cycle;
    bit             posted;
    session.pwr_timeout     = 4;
    session.quiesce_timeout = 4;
    prepare_session(session);
    clear_results();
    pmu.hold_off          = step == 0;
    bench.tile.withhold_quiesce = step == 1;
    start_session(SRC_APB, request_cycle);
    wait_result(2000, posted);
    if (sm_pass || sm_fail || !sm_error) tb_error("timeout did not post incomplete");
    expect_logged(step == 0 ? ERR_PWR_TIMEOUT : ERR_QUIESCE_TIMEOUT);
    if (bench.tile.isolations != 0) tb_error("isolate_o rose after a handshake timeout");
    wait_cycles(30);
    if (step == 0 && !pwr_req) tb_error("pwr_req_o withdrawn before its grant");
    if (step == 1 && !quiesce_req) tb_error("quiesce_req_o withdrawn before its acknowledge");

    // The next start waits for the old handshake and gives up
    start_session(SRC_SM, request_cycle);
    wait_result(2000, posted);
    if (sm_pass || sm_fail || !sm_error) tb_error("start with a busy handshake did not post incomplete");
    expect_logged(ERR_HANDSHAKE_BUSY);

    pmu.hold_off          = 0;
    bench.tile.withhold_quiesce = 0;
    wait_cycles(100);
    if (pwr_req || quiesce_req) tb_error("requests still high after their acknowledges");
  end
  clear_results();
  run_session(base_cfg(1, 2));
endtask

// Grant taken away in the loop: pause, resume, STALLS counts
task automatic test_grant_withdraw();
  amb_session_cfg session = keyon_cfg(2, 4, 0);
  longint         request_cycle;
  bit             posted;
  bit [31:0]      value;
  bit             paused_seen = 0;
  max_cycles = 2_000_000;
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  // Taken away just before a load ends, so the next load must wait
  for (int unsigned n = 0; n < 2; n++) begin
    wait_load(2 + 3 * n, session.length - 2);
    fork
      pmu.withdraw(session.window() + 80 + rng.below(40));
      begin
        wait_cycles(session.window() + 20);
        apb.read_ok(REG_STATUS, value);
        paused_seen |= value[7];
      end
    join
  end
  wait_result(session_limit(session), posted);
  if (!paused_seen) tb_error("STATUS.paused not seen while the grant was withdrawn");
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
  apb.read_ok(REG_STALLS, value);
  tb_note($sformatf("STALLS %0d after two withdrawals", value[15:0]));
  if (value[15:0] < 80) tb_error("STALLS did not count the pause");

  // Withdrawn past the power timeout: ERR_GRANT_TIMEOUT and abort
  session = keyon_cfg(2, 4, 0);
  session.pwr_timeout = 3;
  clear_results();
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_load(3);
  checkers.window_checks = 0;
  fork
    pmu.withdraw(400);
  join_none
  wait_result(session_limit(session), posted);
  check_early_result(SRC_APB);
  expect_logged(ERR_GRANT_TIMEOUT, grant_load());
  wait_cycles(500);
endtask

// ============================================================================
// Shift power
// ============================================================================

// Scan-input toggle probability against 0.5 * 2^-k. The fast suite runs each
// k as a test of its own (toggle_k1 to toggle_k4) so that they run side by side.
task automatic test_toggle_k(int unsigned first_k, int unsigned last_k);
  int unsigned length = MAX_LEN < 256 ? MAX_LEN : 256;
  max_cycles = 40_000_000;
  for (int unsigned k = first_k; k <= last_k; k++) begin
    amb_session_cfg session = base_cfg(1, (65536 + length - 1) / length + 1);
    real            measured;
    real            target = 0.5 / real'(1 << k);
    set_k(session, k);
    session.length = length;
    place_or_fail(session);
    run_session(session);
    measured = real'(stat_input_toggles) / real'(stat_input_samples);
    tb_note($sformatf("k=%0d: scan-input toggle probability %.5f over %0d shift cycles, target %.5f",
                      k, measured, stat_shift_cycles, target));
    if (stat_shift_cycles < 65536) tb_error("fewer than 65,536 shift cycles measured");
    if (measured > 1.05 * target || measured < 0.95 * target) begin
      tb_error($sformatf("toggle probability %.5f at k=%0d outside 5%% of %.5f", measured, k, target));
    end
  end
endtask

// Scan-cell toggles at k = 1 with 20% held, against plain mode
task automatic test_toggle_hold();
  real plain_rate;
  real low_rate;
  real held_fraction;
  real response_rate;
  real expected;
  max_cycles = 20_000_000;
  count_cell_toggles = 1;
  for (int unsigned mode = 0; mode < 2; mode++) begin
    amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 1024 / (INTERVALS < 4 ? INTERVALS : 4));
    if (mode == 0) begin
      session.plain = 1;
    end else begin
      set_k(session, 1);
      session.hold   = CHAINS / 5;
      session.stride = CHAINS > 8 ? 7 : 3;
    end
    set_seeds(session, SEEDS < 4 ? SEEDS : 4, 128);
    run_session(session);
    if (mode == 0) begin
      plain_rate = real'(gold_cell_toggles) / real'(gold_shift_cycles);
    end else begin
      low_rate      = real'(gold_cell_toggles) / real'(gold_shift_cycles);
      held_fraction = real'(stat_held) / real'(stat_held_loads) / real'(CHAINS);
      response_rate = real'(gold_response_toggles) / real'(gold_response_pairs);
    end
  end
  expected = (1.0 - held_fraction) * (response_rate + 0.25) / (response_rate + 0.5);
  tb_note($sformatf("scan-cell toggles per shift cycle: plain %.2f, k=1 with hold %.2f, ratio %.3f",
                    plain_rate, low_rate, low_rate / plain_rate));
  tb_note($sformatf("effective held fraction %.3f, response toggle rate %.3f, expected ratio %.3f",
                    held_fraction, response_rate, expected));
  if (low_rate / plain_rate > 0.60) begin
    tb_error($sformatf("scan-cell toggle ratio %.3f above 0.60", low_rate / plain_rate));
  end
endtask

// ============================================================================
// Test-data register
// ============================================================================

task automatic test_tdr();
  bit [31:0] value;
  bit        error;
  longint    update_cycle;
  max_cycles = 1_000_000;
  tdr_read(REG_ID, value, error);
  if (value != SPEC_ID || error) tb_error($sformatf("TDR read of ID gave %08h error %0b", value, error));
  tdr_write(REG_LENGTH, 32'd48, update_cycle);
  apb.read_ok(REG_LENGTH, value);
  if (value != 48) tb_error($sformatf("LENGTH %0d after a TDR write", value));
  tdr_read(REG_LENGTH, value, error);
  if (value != 48 || error) tb_error($sformatf("TDR read of LENGTH gave %0d error %0b", value, error));
  tdr_write(REG_IRQ_ENABLE, 32'h5, update_cycle);
  apb.read_ok(REG_IRQ_ENABLE, value);
  if (value != 5) tb_error($sformatf("IRQ_ENABLE %0h after a TDR write", value));
  apb.write_ok(REG_IRQ_ENABLE, 32'h0);
  tdr_read(16'h0074, value, error);
  if (!error) tb_error("TDR read of an unmapped address without the error flag");

  // tap_reset and rst_ni in mid-shift perform no command
  for (int unsigned n = 0; n < 2; n++) begin
    bit [TDR_BITS-1:0] captured;
    fork
      tdr_scan({1'b0, 1'b1, REG_LENGTH, 32'd77}, captured, update_cycle);
      begin
        wait (shift_dr);
        wait_cycles(tck_half * 2 * 20);
        if (n == 0) begin
          tap_reset <= 1'b1;
          wait_cycles(3);
          tap_reset <= 1'b0;
        end else begin
          block_reset(3);
        end
      end
    join
    wait_cycles(20);
    apb.read_ok(REG_LENGTH, value);
    if (value != (n == 0 ? 48 : 16)) begin
      tb_error($sformatf("LENGTH %0d, a partial TDR command was performed after %s", value,
                         n == 0 ? "tap_reset_i" : "rst_ni"));
    end
  end
  run_session(base_cfg(1, 2), SRC_TDR);
endtask

// ============================================================================
// Top-up
// ============================================================================

// Stream region sized for the whole session, or shorter so that it wraps
function automatic amb_session_cfg topup_cfg(int unsigned intervals, int unsigned interval_length,
                                             int unsigned divider, int unsigned channels,
                                             bit from_store, bit wrap = 0);
  amb_session_cfg session = base_cfg(intervals, interval_length);
  int unsigned    per_word;
  int unsigned    needed;
  int unsigned    room;
  session.topup             = 1;
  session.divider           = 2'(divider);
  session.channels          = channels;
  session.stream_from_store = from_store;
  if (from_store) begin
    per_word = session.words_per_store_word();
    needed   = (session.topup_words() + per_word - 1) / per_word;
    room     = STORE_WORDS - session.stream_base;
    session.stream_words = needed < room ? needed : room;
    if (wrap) session.stream_words = rng.range(1, session.stream_words);
  end
  return session;
endfunction

function automatic int unsigned random_channels();
  case (rng.below(3))
    0: return 1;
    1: return CHANNEL_LIMIT;
    default: return rng.range(1, CHANNEL_LIMIT);
  endcase
endfunction

task automatic report_topup(string label);
  int unsigned at_two = 0;
  int          total = 0;
  foreach (checkers.overhead[i]) begin
    total += checkers.overhead[i];
    if (checkers.overhead[i] == 2) at_two++;
  end
  tb_note($sformatf("%s: WARMUP*d %0d cycles, overhead beyond it max %0d mean %.2f (%0d of %0d boundaries at 2), held %0d, STALLS %0d, %0d slices on chan_out_o",
                    label, cfg.warmup() * cfg.shift_period(), checkers.max_overhead(),
                    checkers.overhead.size() ? real'(total) / checkers.overhead.size() : 0.0, at_two,
                    checkers.overhead.size(), checkers.held_cycles, session_stalls, chan_slices));
endtask

// Dividers 1 to 8, channel counts up to the limit, pins and store
task automatic test_topup();
  int unsigned sessions = 8;
  void'($value$plusargs("SESSIONS=%d", sessions));
  max_cycles = 1_000_000 * sessions;
  for (int unsigned n = 0; n < sessions; n++) begin
    amb_session_cfg session = topup_cfg(2, 2, n % 4, n == 0 ? 1 : n == 1 ? CHANNEL_LIMIT :
                                        random_channels(), n % 8 >= 4, rng.chance(30));
    session.sig_unload  = rng.chance(50);
    session.dump_enable = rng.chance(70);
    run_session(session, pick_source());
    if (chan_slices != session.patterns() * session.length) begin
      tb_error($sformatf("%0d slices on chan_out_o, expected %0d", chan_slices,
                         session.patterns() * session.length));
    end
    report_topup($sformatf("top-up d=%0d C=%0d %s", session.shift_period(), session.channels,
                           session.stream_from_store ? "store" : "pins"));
  end
endtask

// Solves one cube per load at 80% of the injected bits and returns its words
task automatic solve_cubes(amb_session_cfg session, output int unsigned tried,
                           output int unsigned encoded);
  int unsigned warmup = session.warmup();
  int unsigned fill = (8 * session.channels * (warmup + session.length)) / 10;
  if (fill > CHAINS * session.length) fill = CHAINS * session.length;
  tried   = 0;
  encoded = 0;
  cares.delete();
  preset_words.delete();
  program_registers(apb, session);
  for (int unsigned load = 0; load < session.patterns(); load++) begin
    bit solved = 0;
    for (int unsigned attempt = 0; attempt < 20 && !solved; attempt++) begin
      bit taken[longint];
      gold_model.cube_clear();
      while (taken.size() < fill) begin
        int unsigned tick  = rng.below(session.length);
        int unsigned chain = rng.below(CHAINS);
        bit          value = rng.chance(50);
        if (taken.exists(care_key(tick, chain))) continue;
        taken[care_key(tick, chain)] = 1;
        gold_model.cube_set(tick, chain, value);
        cares[care_key(load, tick)].push_back('{chain: chain, value: value});
      end
      tried++;
      case (gold_model.cube_solve())
        1: begin
          solved = 1;
          encoded++;
          for (int unsigned i = 0; i < warmup + session.length; i++) begin
            bit [CHANNELS-1:0] noise = CHANNELS'(rng.next());
            bit [CHANNELS-1:0] mask = CHANNELS'((1 << session.channels) - 1);
            preset_words.push_back((gold_model.cube_word(i) & mask) | (noise & ~mask));
          end
        end
        0: for (int unsigned t = 0; t < session.length; t++) cares.delete(care_key(load, t));
        default: begin
          tb_error("the model's cube solver reported an error");
          return;
        end
      endcase
    end
    if (!solved) begin
      tb_error($sformatf("no cube of %0d care bits encoded for load %0d in 20 tries", fill, load));
      return;
    end
  end
  for (int unsigned t = 0; t < session.length; t++) preset_words.push_back(CHANNELS'(rng.next()));
endtask

// Encoded cubes from the pins and from the store, every care bit checked at scan_in_o
task automatic test_topup_cubes();
  int unsigned tried;
  int unsigned encoded;
  int unsigned all_tried = 0;
  int unsigned all_encoded = 0;
  int unsigned all_cares = 0;
  max_cycles = 4_000_000;
  for (int unsigned n = 0; n < 4; n++) begin
    amb_session_cfg session = topup_cfg(2, 2, rng.below(2), n < 2 ? CHANNEL_LIMIT : random_channels(),
                                        n % 2);
    solve_cubes(session, tried, encoded);
    all_tried   += tried;
    all_encoded += encoded;
    if (encoded < session.patterns()) return;
    run_session(session, pick_source());
    all_cares += care_checked;
    if (care_checked == 0) tb_error("no care bit was checked");
    tb_note($sformatf("cubes C=%0d %s: %0d care bits checked, %0d wrong", session.channels,
                      session.stream_from_store ? "store" : "pins", care_checked, care_errors));
    cares.delete();
  end
  tb_note($sformatf("%0d of %0d cubes encoded at 80%% fill, %0d care bits checked", all_encoded,
                    all_tried, all_cares));
endtask

// The same words from the pins and from the store give the same session
task automatic test_topup_store_pins();
  amb_session_cfg    pins_session;
  amb_session_cfg    store_session;
  bit [CHANNELS-1:0] words[$];
  chain_vec_t        pins_trace[$];
  sig_t              pins_signatures[$];
  max_cycles = 4_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    pins_session  = topup_cfg(2, 2, n, n == 0 ? CHANNEL_LIMIT : random_channels(), 0);
    store_session = topup_cfg(2, 2, n, pins_session.channels, 1);
    store_session.sig_unload = 1;
    pins_session.sig_unload  = 1;
    words.delete();
    for (int unsigned i = 0; i < pins_session.topup_words(); i++) words.push_back(CHANNELS'(rng.next()));
    trace_ticks = 1;

    preset_words = words;
    run_session(pins_session);
    pins_trace = tick_trace;
    pins_signatures.delete();
    for (int k = 0; k < run_model.intervals_done(); k++) pins_signatures.push_back(run_model.signature(k));

    preset_words = words;
    run_session(store_session);
    trace_ticks = 0;
    if (tick_trace.size() != pins_trace.size()) begin
      tb_error($sformatf("%0d ticks from the store, %0d from the pins", tick_trace.size(),
                         pins_trace.size()));
    end
    foreach (tick_trace[i]) begin
      if (i < pins_trace.size() && tick_trace[i] != pins_trace[i]) begin
        tb_error($sformatf("scan_in_o of tick %0d differs between store and pins, %s", i,
                           chain_diff(pins_trace[i], tick_trace[i])));
        break;
      end
    end
    for (int k = 0; k < run_model.intervals_done(); k++) begin
      if (k >= pins_signatures.size() || run_model.signature(k) != pins_signatures[k]) begin
        tb_error($sformatf("signature of interval %0d differs between store and pins", k));
      end
    end
    tb_note($sformatf("C=%0d d=%0d: %0d ticks and %0d signatures equal from pins and store",
                      pins_session.channels, pins_session.shift_period(), tick_trace.size(),
                      pins_signatures.size()));
  end
endtask

// Store stream at d = 1 with the widest word while APB reads the store
task automatic test_topup_starve();
  longint request_cycle;
  word_t  word;
  max_cycles = 4_000_000;
  apb.idle_max = 0;
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = topup_cfg(INTERVALS < 4 ? INTERVALS : 4, 1, 0, CHANNEL_LIMIT, 1, n == 1);
    session.sig_unload = n == 1;
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    while (sm_busy) apb.store_read(rng.below(STORE_WORDS), word);
    finish_session(SRC_APB);
    check_complete_session();
    report_topup($sformatf("starve C=%0d stream of %0d words", session.channels, session.stream_words));
  end
endtask

// One word per tick at every divider: no tick held, 2 cycles beyond the warm-up
task automatic test_topup_throughput();
  longint request_cycle;
  word_t  word;
  max_cycles = 6_000_000;
  for (int unsigned divider = 0; divider < 4; divider++) begin
    for (int unsigned from_store = 0; from_store < 2; from_store++) begin
      amb_session_cfg session = topup_cfg(2, 2, divider, CHANNEL_LIMIT, from_store);
      prepare_session(session);
      start_session(SRC_APB, request_cycle);
      if (from_store) while (sm_busy) apb.store_read(rng.below(STORE_WORDS), word);
      finish_session(SRC_APB);
      check_complete_session();
      report_topup($sformatf("throughput d=%0d %s", session.shift_period(),
                             from_store ? "store under APB reads" : "pins"));
      if (checkers.measured_stalls() != 0 || session_stalls != 0) begin
        tb_error($sformatf("%0d held cycles measured, STALLS %0d, at d=%0d from the %s", checkers.measured_stalls(),
                           session_stalls, session.shift_period(), from_store ? "store" : "pins"));
      end
      foreach (checkers.overhead[i]) begin
        if (checkers.overhead[i] != 2) begin
          tb_error($sformatf("boundary %0d: %0d cycles beyond WARMUP*d, expected 2", i,
                             checkers.overhead[i]));
          break;
        end
      end
    end
  end
endtask

// Abort at random cycles, warm-up included
task automatic test_topup_abort();
  int unsigned sessions = 9;
  void'($value$plusargs("SESSIONS=%d", sessions));
  max_cycles = 400_000 * (sessions + 2);
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;
  for (int unsigned n = 0; n < sessions; n++) begin
    amb_session_cfg session = topup_cfg(2, 2, rng.below(3), random_channels(), rng.chance(40));
    session.sig_unload = rng.chance(50);
    topup_abort_once(session, n % 3);
  end

  // Words requested or buffered before the aborts are gone
  clear_results();
  run_session(topup_cfg(2, 2, 0, CHANNEL_LIMIT, 0));
  run_session(base_cfg(1, 2));
endtask

// Phase 0 aborts in shift, 1 in the warm-up of a later load, 2 in the warm-up of load 0
task automatic topup_abort_once(amb_session_cfg session, int unsigned phase);
  longint      request_cycle;
  longint      latency;
  source_e     abort_source = pick_source();
  source_e     start_source = pick_source();
  int unsigned warm = session.warmup() * session.shift_period();
  int          target_load;
  bit          aborted;
  string       where;
  prepare_session(session);
  start_session(start_source, request_cycle);
  case (phase)
    0: begin
      target_load = rng.range(0, session.patterns());
      wait_load(target_load, rng.below(session.length));
      wait_cycles(rng.below(session.window() + 4));
      where = $sformatf("load %0d tick %0d", sb_load, sb_index);
    end
    1: begin
      target_load = rng.range(0, session.patterns() - 2);
      wait_load(target_load, session.length - 1);
      wait_cycles(session.shift_period() + session.window() + 2 + rng.below(warm));
      where = $sformatf("warm-up of load %0d", target_load + 1);
      if (sb_load != target_load) where = $sformatf("load %0d (warm-up missed)", sb_load);
    end
    default: begin
      while (!scan_en && sm_busy) @(negedge clk);
      wait_cycles(session.settle + 2 + rng.below(warm));
      where = sb_ticks == 0 ? "warm-up of load 0" : "load 0 (warm-up missed)";
    end
  endcase
  abort_checked(session, start_source, abort_source, where, latency, aborted);
  if (!aborted) return;
  tb_note($sformatf("[%s] abort from source %0d in the %s, idle after %0d cycles, %0d words requested",
                    session.describe(), abort_source, where, latency, tester.requested));
  wait_cycles(8);
  if (chan_out_valid || chan_in_req) tb_error("channel outputs active after the aborted session");
endtask

// rst_ni alone in the warm-up or the shift of a top-up session
task automatic test_topup_reset();
  max_cycles = 4_000_000;
  for (int unsigned n = 0; n < 4; n++) begin
    amb_session_cfg session = topup_cfg(2, 2, rng.below(2), random_channels(), n >= 2);
    int unsigned    warm = session.warmup() * session.shift_period();
    longint         request_cycle;
    prepare_session(session);
    start_session(pick_source(), request_cycle);
    if (n % 2 == 0) begin
      wait_load(rng.range(0, session.patterns() - 2), session.length - 1);
      wait_cycles(session.shift_period() + session.window() + 2 + rng.below(warm));
    end else begin
      wait_load(rng.range(0, session.patterns()), rng.below(session.length));
    end
    tb_note($sformatf("rst_ni in the %s after load %0d tick %0d", n % 2 == 0 ? "warm-up" : "shift",
                      sb_load, sb_index));
    reset_then_access(rng.range(1, 5), n % 2);
    check_after_reset(session);
    wait_cycles(20);
    if (chan_in_req || chan_out_valid) tb_error("channel outputs active after rst_ni");
  end
  run_session(topup_cfg(2, 2, 0, CHANNEL_LIMIT, 0));
  run_session(topup_cfg(2, 2, 1, CHANNEL_LIMIT, 1));
endtask

// rst_ni pulses shorter than a cycle that span no rising edge, in top-up and BIST sessions
task automatic test_reset_short_pulse();
  max_cycles = 2_000_000;
  for (int unsigned n = 0; n < 4; n++) begin
    amb_session_cfg session = n % 2 ? keyon_cfg(2, 3, 0) : topup_cfg(2, 2, 0, random_channels(), 0);
    longint         request_cycle;
    prepare_session(session);
    start_session(pick_source(), request_cycle);
    wait_load(rng.range(0, session.patterns()), rng.below(session.length));
    @(posedge clk);
    #(rng.range(2, CLOCK_PS / 2 - 4));
    rst_n = 1'b0;
    run_model.reset();
    gold_model.reset();
    sb_active = 0;
    checkers.window_checks = 0;
    checkers.quiet_from = -1;
    tester.disarm();
    @(negedge clk);
    rst_n <= 1'b1;
    @(negedge clk);
    tb_note($sformatf("rst_ni pulse inside cycle %0d, after load %0d tick %0d", cycle - 1, sb_load,
                      sb_index));
    check_after_reset(session);
  end
  run_session(topup_cfg(2, 2, 0, CHANNEL_LIMIT, 0));
endtask

// Reset released together with the setup phase of an APB access
task automatic reset_then_access(int unsigned cycles, bit write);
  int unsigned waits = 0;
  bit [31:0]   value;
  #(reset_phase());
  rst_n = 1'b0;
  run_model.reset();
  gold_model.reset();
  sb_active = 0;
  checkers.window_checks = 0;
  checkers.quiet_from = -1;
  tester.disarm();
  apb.idle();
  @(posedge clk);
  repeat (cycles) @(negedge clk);
  rst_n           <= 1'b1;
  apb_bus.psel    <= 1'b1;
  apb_bus.penable <= 1'b0;
  apb_bus.pwrite  <= write;
  apb_bus.paddr   <= write ? REG_LENGTH : REG_ID;
  apb_bus.pwdata  <= 32'd37;
  apb_bus.pstrb   <= write ? 4'b1111 : 4'b0000;
  @(negedge clk);
  apb_bus.penable <= 1'b1;
  forever begin
    #1;
    if (apb_bus.pready || waits > 20) break;
    waits++;
    @(negedge clk);
  end
  value = apb_bus.prdata;
  if (!apb_bus.pready || apb_bus.pslverr || waits != 1) begin
    tb_error($sformatf("first access after rst_ni: ready %0b error %0b after %0d wait states",
                       apb_bus.pready, apb_bus.pslverr, waits));
  end
  @(negedge clk);
  apb.idle();
  if (write) begin
    run_model.reg_write(REG_LENGTH, 32'd37);
    gold_model.reg_write(REG_LENGTH, 32'd37);
    apb.read_ok(REG_LENGTH, value);
    if (value != 37) tb_error($sformatf("LENGTH %0d after a write in the first cycle after rst_ni", value));
    apb.write_ok(REG_LENGTH, 32'd16);
  end else if (value != SPEC_ID) begin
    tb_error($sformatf("ID %08h read in the first cycle after rst_ni", value));
  end
endtask

// A BIST session right after a top-up session matches from its first bit
task automatic test_bist_after_topup();
  max_cycles = 4_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    run_session(topup_cfg(2, 2, n, random_channels(), n));
    run_session(keyon_cfg(2, 2, n));
  end
endtask

// Interval signatures on the channels in BIST and top-up sessions
task automatic test_sig_unload();
  max_cycles = 2_000_000;
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = keyon_cfg(INTERVALS < 3 ? INTERVALS : 3, 2, n);
    session.sig_unload  = 1;
    session.dump_enable = n;
    run_session(session);
    tb_note($sformatf("BIST: %0d signature words on chan_out_o, held %0d", sig_words_seen.size(),
                      checkers.held_cycles));
  end
  for (int unsigned n = 0; n < 2; n++) begin
    amb_session_cfg session = topup_cfg(INTERVALS < 3 ? INTERVALS : 3, 2, n, random_channels(), n);
    session.sig_unload = 1;
    run_session(session);
    tb_note($sformatf("top-up: %0d signature words on chan_out_o, held %0d", sig_words_seen.size(),
                      checkers.held_cycles));
  end
endtask

// Cycles of one pattern in which chan_out_o carries no slice
function automatic int unsigned free_cycles(amb_session_cfg session);
  int unsigned cycles = (session.warmup() + session.length) * session.shift_period() +
                        session.window() + 2;
  return session.topup ? cycles - session.length : cycles;
endfunction

// Intervals of one pattern with long signatures: the queue fills and holds ticks
task automatic test_sig_unload_full();
  int unsigned sessions = 4;
  void'($value$plusargs("SESSIONS=%d", sessions));
  max_cycles = 1_000_000 * sessions;
  for (int unsigned n = 0; n < sessions; n++) begin
    amb_session_cfg session;
    int unsigned    intervals = INTERVALS < 8 ? INTERVALS : 8;
    if (n % 4 < 2) begin
      session = base_cfg(intervals, 1);
      session.divider = 2'(n % 4);
    end else begin
      session = topup_cfg(intervals, 1, 0, random_channels(), n % 4 == 3);
    end
    session.sig_unload  = 1;
    session.dump_enable = n % 2;
    run_session(session);
    tb_note($sformatf("%s d=%0d: %0d signature words of %0d each, %0d cycles free of slices per pattern, %0d held cycles, STALLS %0d",
                      session.topup ? "top-up" : "BIST", session.shift_period(),
                      sig_words_seen.size(), SIG_WORDS, free_cycles(session), checkers.held_cycles,
                      session_stalls));

    // With fewer free cycles per interval than words the queue must fill
    if (SIG_WORDS > free_cycles(session) && checkers.held_cycles == 0) begin
      tb_error("the signature queue never held a tick back");
    end
  end
endtask

// Several CTRL bits in one write: clear, then start, then abort
task automatic test_ctrl_multi();
  amb_session_cfg session = base_cfg(1, 2);
  bit             posted;
  max_cycles = 500_000;

  // Start and clear: the clear acts first, the session runs
  prepare_session(session);
  arm_session();
  apb.write_ok(REG_CTRL, 32'h5);
  finish_session(SRC_APB);
  check_complete_session();

  // Start and abort: the abort meets a session still before isolation
  prepare_session(session);
  clear_results();
  arm_session();
  apb.write_ok(REG_CTRL, 32'h3);
  wait_result(2000, posted);
  wait_cycles(30);
  if (sm_pass || sm_fail || !sm_error) tb_error("start with abort did not post incomplete");
  expect_logged(ERR_ABORT, SRC_APB);
  if (bench.tile.isolations != 0 || bench.tile.reset_requests != 0) tb_error("start with abort touched the tile");
  wait_cycles(100);
  if (pwr_req || quiesce_req) tb_error("requests still high after the abort");
endtask

// Aborts in the last cycles before the result: ignored, the result stands
task automatic test_abort_at_post();
  amb_session_cfg session = base_cfg(1, 2);
  longint         request_cycle;
  longint         abort_cycle;
  bit             posted;
  longint         span;
  int unsigned    applied = 0;
  max_cycles = 1_000_000;
  fixed_latencies();

  // Reference run for the distance from the start to the result
  prepare_session(session);
  start_session(SRC_SM, request_cycle);
  wait_result(session_limit(session), posted);
  span = done_cycle - request_cycle;
  for (int unsigned back = 0; back <= 6; back++) begin
    prepare_session(session);
    start_session(SRC_SM, request_cycle);
    while (cycle < request_cycle + span - back) @(negedge clk);
    if (done_rises != session_rises) begin
      tb_note("result came early, abort skipped");
      continue;
    end
    applied++;
    abort_session(SRC_SM, abort_cycle);
    checkers.quiet_from = -1;
    wait_result(200, posted);
    tb_note($sformatf("abort %0d cycles before the expected result: %s", back,
                      sm_pass ? "pass stands" : "not pass"));
    check_result(expected_result(0), SRC_SM);
  end
  if (applied < 3) tb_error($sformatf("only %0d aborts reached the end of a session", applied));
endtask

// ============================================================================
// Registers and status
// ============================================================================

// Programming registers read back as the model keeps them, reserved bits zero
task automatic test_register_readback();
  bit [15:0] registers[$] = '{REG_MODE, REG_LENGTH, REG_CAPTURE, REG_SHAPE, REG_HOLD, REG_PATTERNS,
                              REG_RESEED, REG_TOPUP, REG_TIMEOUT0, REG_TIMEOUT1, REG_WATCHDOG,
                              REG_SEED_BASE, REG_GOLD_BASE, REG_DUMP_BASE, REG_SMASK_BASE,
                              REG_PMASK_BASE, REG_PMASK_COUNT, REG_STREAM_BASE, REG_STREAM_WORDS,
                              REG_BISECT, REG_BISECT_BASE, 16'(REG_POLY0), 16'(REG_POLY0 + 4),
                              16'(REG_POLY0 + 8), 16'(REG_POLY0 + 12), REG_POWER};
  bit [31:0] value;
  bit [31:0] written;
  max_cycles = 200_000;
  apb.read_ok(REG_BUILD2, value);
  if (value != {4'($clog2(STORE_WORDS)), 3'(SE_PIPE), 9'(INTERVALS), 7'd0, 9'(SEEDS)}) begin
    tb_error($sformatf("BUILD2 %08h", value));
  end
  apb.read_ok(REG_ID, value);
  if (value != SPEC_ID) tb_error($sformatf("ID %08h", value));
  for (int unsigned round = 0; round < 4; round++) begin
    foreach (registers[i]) begin
      written = round == 0 ? 32'hFFFF_FFFF : round == 1 ? 32'h0 : 32'(rng.next());
      apb.write_ok(registers[i], written);
      apb.read_ok(registers[i], value);

      // Fields of absent groups are not defined either way
      for (int unsigned g = GROUPS; g < MAX_GROUPS; g++) begin
        if (registers[i] == REG_MODE) value[16+g] = 1'b0;
        if (registers[i] == REG_SHAPE) value[3*g+:3] = '0;
      end
      if (value != amb_dpi_reg_read(run_model.handle, registers[i])) begin
        tb_error($sformatf("register %03h reads %08h after writing %08h, model keeps %08h",
                           registers[i], value, written,
                           amb_dpi_reg_read(run_model.handle, registers[i])));
      end
    end
  end
  block_reset(2);
  run_session(base_cfg(1, 2));
endtask

// Status that clear empties while idle
bit [15:0] registers_cleared[$] = '{REG_STATUS, REG_FAIL_INTERVAL, REG_STALLS, REG_ERR_STATUS,
                                    REG_ERR_LOG0, REG_FAIL_MAP0};

// Clear and abort while idle, a result that stays, the error log overflow
task automatic test_idle_commands();
  amb_session_cfg session = base_cfg(INTERVALS < 2 ? INTERVALS : 2, 2);
  longint         request_cycle;
  bit             posted;
  bit [31:0]      value;
  max_cycles = 1_000_000;

  // A failing session, then an abort while idle leaves its result alone
  prepare_session(session);
  golden[0][MISR_W-1] = ~golden[0][MISR_W-1];
  store.put_sig(session.gold_base, 0, golden[0]);
  for (int unsigned w = 0; w < MW; w++) apb.store_write(session.gold_base + w, store.words[session.gold_base+w]);
  start_session(SRC_SM, request_cycle);
  wait_result(session_limit(session), posted);
  sm_pulse_abort(request_cycle);
  apb.write_ok(REG_CTRL, 32'h2);
  wait_cycles(10);
  if (sm_busy || pwr_req || quiesce_req) tb_error("abort while idle started something");
  check_result(expected_result(0), SRC_SM);

  // Clear while idle
  apb.write_ok(REG_CTRL, 32'h4);
  wait_cycles(3);
  if (sm_done || sm_pass || sm_fail || sm_error || sm_fail_interval != 0) begin
    tb_error("clear left a result on the safety-manager pins");
  end
  // The start source stays until the next accepted start
  foreach (registers_cleared[i]) begin
    apb.read_ok(registers_cleared[i], value);
    if (registers_cleared[i] == REG_STATUS) begin
      value[11:9] = '0;
      value[5:4]  = '0;
    end
    if (value != 0) tb_error($sformatf("register %03h %08h after clear", registers_cleared[i], value));
  end

  // An accepted start clears the result and the fail map at once
  prepare_session(session);
  golden[0][0] = ~golden[0][0];
  store.put_sig(session.gold_base, 0, golden[0]);
  for (int unsigned w = 0; w < MW; w++) apb.store_write(session.gold_base + w, store.words[session.gold_base+w]);
  start_session(SRC_APB, request_cycle);
  wait_result(session_limit(session), posted);
  session = base_cfg(INTERVALS < 2 ? INTERVALS : 2, 2);
  prepare_session(session);
  start_session(SRC_SM, request_cycle);
  if (sm_done || sm_fail || sm_fail_interval != 0) tb_error("an accepted start left the old result on the pins");
  apb.read_ok(REG_FAIL_MAP0, value);
  if (value != 0) tb_error($sformatf("FAIL_MAP0 %08h after an accepted start", value));
  apb.read_ok(REG_FAIL_INTERVAL, value);
  if (value[31]) tb_error("FAIL_INTERVAL valid after an accepted start");
  finish_session(SRC_SM);

  // Nine logged errors: eight kept, the overflow flag set
  for (int unsigned n = 0; n < 9; n++) begin
    amb_session_cfg broken = broken_cfg(12);
    prepare_session(broken, 0);
    start_session(pick_source(), request_cycle);
    wait_result(2000, posted);
  end
  apb.read_ok(REG_ERR_STATUS, value);
  if (value[3:0] != 8 || !value[4]) tb_error($sformatf("ERR_STATUS %08h after nine errors", value));
  apb.write_ok(REG_CTRL, 32'h4);
  apb.read_ok(REG_ERR_STATUS, value);
  if (value != 0) tb_error($sformatf("ERR_STATUS %08h after clear", value));
endtask

// Starts from the pins and the bus that meet in one cycle give one session
task automatic test_start_same_cycle();
  amb_session_cfg session = base_cfg(1, 2);
  int unsigned    pulses;
  bit [31:0]      value;
  max_cycles = 500_000;
  prepare_session(session);
  clear_results();
  pulses = refused_pulses;
  arm_session();

  // The APB write's last cycle is two cycles after its setup cycle
  fork
    apb.write_ok(REG_CTRL, 32'h1);
    begin
      do begin
        @(negedge clk);
        #1;
      end while (!(apb_bus.psel && !apb_bus.penable));
      @(negedge clk);
      @(negedge clk);
      sm_start <= 1'b1;
      wait_cycles(3);
      sm_start <= 1'b0;
    end
  join
  finish_session(SRC_SM);
  check_complete_session();
  apb.read_ok(REG_ERR_STATUS, value);
  if (value != 0 || refused_pulses != pulses) tb_error("a start in the same cycle was refused");
endtask

// Session watchdog: abort, tile reset, incomplete with the load number
task automatic test_watchdog();
  amb_session_cfg session = keyon_cfg(2, 40, 0);
  longint         request_cycle;
  longint         idle_cycle;
  bit             posted;
  int unsigned    count;
  bit [31:0]      entries[ERR_DEPTH];
  longint         limit;
  int             low;
  int             high;
  max_cycles = 1_000_000;
  session.watchdog = 1;
  prepare_session(session);
  clear_results();
  start_session(SRC_APB, request_cycle);
  limit = request_cycle + WATCHDOG_UNIT;

  // The expiry counts from the acceptance, a cycle or two after the request
  wait (cycle >= limit - 4);
  checkers.window_checks = 0;
  checkers.quiet_from = limit + 8;
  wait_result(4 * WATCHDOG_UNIT, posted);
  idle_cycle = cycle;
  wait_cycles(4);
  if (idle_cycle > limit + 64) tb_error($sformatf("idle %0d cycles after the watchdog expired", idle_cycle - limit));
  check_early_result(SRC_APB);
  read_error_log(count, entries);
  watchdog_loads(watchdog_cycle(request_cycle + 1, 1), watchdog_cycle(request_cycle + 1, 1), low, high);
  if (count == 0 || entries[0][7:0] != ERR_WATCHDOG) begin
    tb_error($sformatf("watchdog not logged first, log %08h", entries[0]));
  end else if (int'(entries[0][31:16]) < low || int'(entries[0][31:16]) > high) begin
    tb_error($sformatf("watchdog logged load %0d, the last tick before it was in load %0d%s", entries[0][31:16],
                       low, high != low ? $sformatf(" or %0d", high) : ""));
  end
  if (bench.tile.reset_requests != 1) tb_error("the watchdog after isolation did not reset the tile");

  // Before isolation: no tile reset, the power request completes later
  session = base_cfg(1, 2);
  session.watchdog = 1;
  clear_results();
  prepare_session(session);
  pmu.hold_off = 1;
  start_session(SRC_SM, request_cycle);
  wait_result(4 * WATCHDOG_UNIT, posted);
  check_early_result(SRC_SM);
  expect_logged(ERR_WATCHDOG, 0);
  if (bench.tile.isolations != 0 || bench.tile.reset_requests != 0) tb_error("watchdog before isolation touched the tile");
  if (!pwr_req) tb_error("pwr_req_o withdrawn before its grant");
  pmu.hold_off = 0;
  wait_cycles(100);
  if (pwr_req) tb_error("pwr_req_o still high after its grant");
endtask

// Worst store traffic: masks, reseed and interval end on every pattern, APB reading
task automatic test_overhead_worst();
  amb_session_cfg session = base_cfg(INTERVALS < 32 ? INTERVALS : 32, 1);
  longint         request_cycle;
  word_t          word;
  max_cycles = 2_000_000;
  set_seeds(session, SEEDS < 4 ? SEEDS : 4, 1);
  session.length = 16 > BASE_LENGTH ? 16 : BASE_LENGTH;
  session.hold   = CHAINS / 4;
  session.stride = 1;
  session.pattern_mask_enable = 1;
  for (int unsigned p = 0; p < session.patterns(); p++) begin
    session.pmask_pattern.push_back(p);
    session.pmask_value.push_back(rng.chain_bits(10));
  end
  while (!session.place_regions()) begin
    void'(session.pmask_pattern.pop_back());
    void'(session.pmask_value.pop_back());
  end
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  while (sm_busy) apb.store_read(rng.below(STORE_WORDS), word);
  finish_session(SRC_APB);
  check_complete_session();
  report_overhead(session.divider);
endtask

// ============================================================================
// Coverage closure
// ============================================================================

// Every shaper k, hold class and capture mode in one short session each
task automatic test_shape_sweep();
  int unsigned n = 0;
  max_cycles = 4_000_000;
  for (int unsigned k = 0; k <= 4; k++) begin
    for (int unsigned hold_class = 0; hold_class < 3; hold_class++) begin
      for (int unsigned mode = 0; mode < 3; mode++) begin
        amb_session_cfg session = base_cfg(1, 2);
        set_k(session, k);
        case (hold_class)
          0:       session.hold = 0;
          1:       session.hold = rng.range(1, CHAINS / 2 - 1);
          default: session.hold = CHAINS / 2;
        endcase
        session.stride       = rng.range(1, CHAINS - 1);
        session.double_pulse = mode != 0;
        session.stagger      = mode == 2 || (mode == 0 && rng.chance(50));
        session.divider      = 2'(n % 4);
        session.settle       = rng.range(1, 4);
        session.dead         = rng.below(4);
        session.gap          = rng.below(4);
        run_session(session, pick_source());
        n++;
      end
    end
  end
endtask

// Abort from sm_abort_i in the present cycle, which is the request cycle
task automatic abort_here(output longint request_cycle);
  checkers.window_checks = 0;
  sm_abort            <= 1'b1;
  request_cycle       = cycle;
  checkers.quiet_from = cycle + 2;
  tester.quiet_from   = cycle + 2;
  chan_quiet_from     = cycle + 2;
  sig_stop            = cycle;
  repeat (2) @(negedge clk);
  sm_abort <= 1'b0;
endtask

// Waits on falling edges until the ports show the state, false if the session ended first
task automatic wait_port_state(string state, output bit reached);
  logic [GROUPS-1:0] capture_q = '0;
  reached = 0;
  while (sm_busy && !reached) begin
    @(negedge clk);
    case (state)
      "seed_load":      reached = isolate && !scan_en;
      "capture_window": reached = !scan_en && !(|capture_en) && sb_load >= 1;
      "first_pulse":    reached = (|capture_en) && capture_q == '0;
      "second_pulse":   reached = (capture_en & capture_q) != '0;
      "post_test":      reached = tile_reset_req;
      default:          reached = 0;
    endcase
    capture_q = capture_en;
  end
endtask

// Abort after isolation: idle within the bound, incomplete, one tile reset
task automatic abort_isolated(source_e start_source, string state, bit bounded = 1);
  longint abort_cycle;
  longint idle_cycle;
  bit     posted;
  if (!sm_busy || !isolate) begin
    tb_error($sformatf("session ended before an abort in the %s", state));
    return;
  end
  abort_here(abort_cycle);
  wait_idle(bounded ? 200 : 2000, idle_cycle);
  if (bounded && idle_cycle - abort_cycle > 64) begin
    tb_error($sformatf("idle %0d cycles after an abort in the %s, limit 64", idle_cycle - abort_cycle,
                       state));
  end
  if (|capture_en) tb_error($sformatf("capture enable left asserted after an abort in the %s", state));
  wait_result(100, posted);
  check_early_result(start_source);
  expect_logged(ERR_ABORT, SRC_SM);
  if (bench.tile.reset_requests != 1) tb_error($sformatf("an abort in the %s did not reset the tile", state));
  tb_note($sformatf("abort in the %s: idle after %0d cycles", state, idle_cycle - abort_cycle));
endtask

// Abort before isolation: incomplete, the tile untouched, requests complete later
task automatic abort_early(source_e start_source, string state);
  longint abort_cycle;
  longint idle_cycle;
  bit     posted;
  abort_here(abort_cycle);
  wait_result(400, posted);
  wait_idle(100, idle_cycle);
  if (sm_pass || sm_fail || !sm_error) tb_error($sformatf("abort in the %s did not post incomplete", state));
  expect_logged(ERR_ABORT, SRC_SM);
  if (bench.tile.reset_requests != 0 || bench.tile.isolations != 0) begin
    tb_error($sformatf("abort in the %s touched the tile", state));
  end
  tb_note($sformatf("abort in the %s: result after %0d cycles", state, done_cycle - abort_cycle));
endtask

// One abort in every sequencer state that the ports show
task automatic test_abort_states();
  string          states[$] = '{"shift", "capture_window", "first_pulse", "second_pulse", "seed_load",
                                "final_unload", "warmup"};
  amb_session_cfg session;
  longint         request_cycle;
  longint         abort_cycle;
  bit             posted;
  bit             reached;
  max_cycles = 3_000_000;
  bench.tile.reset_latency_min = 1;
  bench.tile.reset_latency_max = 12;

  // After isolation
  foreach (states[i]) begin
    source_e start_source = pick_source();
    if (states[i] == "warmup") session = topup_cfg(2, 2, rng.below(2), CHANNEL_LIMIT, rng.chance(50));
    else session = keyon_cfg(2, 3, rng.below(2));
    session.double_pulse = 1;
    clear_results();
    prepare_session(session);
    start_session(start_source, request_cycle);
    case (states[i])
      "shift":        wait_load(rng.range(1, session.patterns() - 1), rng.below(session.length));
      "final_unload": wait_load(session.patterns(), rng.below(session.length));
      "capture_window", "first_pulse", "second_pulse": begin
        wait_load(rng.range(1, session.patterns() - 1));
        wait_port_state(states[i], reached);
      end
      "warmup": begin
        wait_load(0, session.length - 1);
        do @(negedge clk); while (sm_busy && scan_en);
        do @(negedge clk); while (sm_busy && !scan_en);
      end
      default: wait_port_state(states[i], reached);
    endcase
    abort_isolated(start_source, states[i]);
  end

  // Paused for the power grant between loads; the bound assumes the grant, so none applies
  session = keyon_cfg(2, 3, 0);
  clear_results();
  prepare_session(session);
  start_session(SRC_SM, request_cycle);
  wait_load(2, session.length - 2);
  fork
    pmu.withdraw(session.window() + 300);
  join_none
  do @(negedge clk); while (sm_busy && (scan_en || pwr_grant));
  wait_cycles(session.window() + 20);
  abort_isolated(SRC_SM, "grant pause", 0);
  wait_cycles(session.window() + 400);
  if (pwr_req) tb_error("pwr_req_o still high after the grant pause ended");

  // In the post-test reset the abort is ignored
  session = keyon_cfg(2, 3, 0);
  clear_results();
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_port_state("post_test", reached);
  if (!reached) tb_error("tile_reset_req_o not seen");
  abort_here(abort_cycle);
  checkers.quiet_from = -1;
  wait_result(400, posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();

  // While idle the abort is ignored and the result stands
  abort_here(abort_cycle);
  wait_cycles(10);
  if (sm_busy || pwr_req || quiesce_req) tb_error("abort while idle started something");
  check_result(expected_result(0), SRC_APB);

  // Waiting for the power grant, then for the quiesce acknowledge
  for (int unsigned step = 0; step < 2; step++) begin
    session = base_cfg(1, 2);
    clear_results();
    prepare_session(session);
    pmu.hold_off          = step == 0;
    bench.tile.withhold_quiesce = step == 1;
    start_session(SRC_APB, request_cycle);
    if (step == 0) wait (pwr_req);
    else wait (quiesce_req);
    wait_cycles(rng.range(2, 20));
    abort_early(SRC_APB, step == 0 ? "power wait" : "quiesce wait");
    pmu.hold_off          = 0;
    bench.tile.withhold_quiesce = 0;
    wait_cycles(100);
    if (pwr_req || quiesce_req) tb_error("requests still high after their acknowledges");
  end

  // Waiting for the previous power handshake to complete
  pmu.release_delay = 3000;
  clear_results();
  run_session(base_cfg(1, 2));
  session = base_cfg(1, 2);
  clear_results();
  prepare_session(session);
  if (!pwr_grant) tb_error("power grant fell before the next start");
  start_session(SRC_APB, request_cycle);
  wait_cycles(4);
  if (pwr_req) tb_error("pwr_req_o rose before the previous grant fell");
  abort_early(SRC_APB, "wait for the previous handshake");
  pmu.release_delay = 0;
  while (pwr_grant) @(negedge clk);
  clear_results();
  run_session(base_cfg(1, 2));
endtask

// ============================================================================
// Sequencer state
// ============================================================================

// STATUS.state codes
localparam int unsigned STATE_IDLE       = 0;
localparam int unsigned STATE_CHECK      = 1;
localparam int unsigned STATE_HS_WAIT    = 2;
localparam int unsigned STATE_PWR_WAIT   = 3;
localparam int unsigned STATE_QUIESCE    = 4;
localparam int unsigned STATE_ISOLATE    = 5;
localparam int unsigned STATE_INIT       = 6;
localparam int unsigned STATE_LOAD       = 7;
localparam int unsigned STATE_CAPTURE    = 8;
localparam int unsigned STATE_BOUNDARY   = 9;
localparam int unsigned STATE_PAUSE      = 10;
localparam int unsigned STATE_DRAIN      = 11;
localparam int unsigned STATE_TEST_OFF   = 12;
localparam int unsigned STATE_RESET_WAIT = 13;
localparam int unsigned STATE_RESET_HALT = 14;
localparam int unsigned STATE_RELEASE    = 15;
localparam int unsigned STATE_POST       = 16;
localparam int unsigned STATE_CODES      = 18;

// A read is checked against every code the ports allowed from a few cycles
// before its setup phase to two cycles after it completed. The margin covers
// the two-flop synchronizers and the registered read path.
localparam int unsigned STATE_BEFORE  = 6;
localparam int unsigned STATE_AFTER   = 2;
localparam int unsigned STATE_HISTORY = 64;

bit [31:0]   state_allowed[STATE_HISTORY];
longint      state_allowed_cycle[STATE_HISTORY];
int unsigned state_exact[STATE_CODES];

function automatic bit [31:0] state_set(int unsigned code);
  return 32'(1) << code;
endfunction

function automatic string state_list(bit [31:0] allowed);
  string text = "";
  for (int unsigned code = 0; code < 32; code++) begin
    if (allowed[code]) text = {text, text == "" ? "" : " ", $sformatf("%0d", code)};
  end
  return text == "" ? "none" : text;
endfunction

// Codes that the port values of this cycle allow
function automatic bit [31:0] port_states(int unsigned ticks, int unsigned loads_at_fall,
                                          longint grant_low, longint done_age);
  longint pause_after;
  bit     shifting;

  // Before isolation
  if (!sm_busy) return state_set(STATE_IDLE);
  if (!isolate) begin
    if (!pwr_req && !quiesce_req) return state_set(STATE_CHECK) | state_set(STATE_HS_WAIT) |
                                         state_set(STATE_POST);
    if (!quiesce_req && !pwr_grant) return state_set(STATE_PWR_WAIT);
    if (quiesce_req && !quiesce_ack) return state_set(STATE_QUIESCE);
    return state_set(STATE_PWR_WAIT) | state_set(STATE_QUIESCE) | state_set(STATE_ISOLATE) |
           state_set(STATE_RELEASE) | state_set(STATE_POST);
  end

  // Post-test reset
  if (tile_reset_req) begin
    if (tile_reset_ack) return state_set(STATE_RESET_WAIT) | state_set(STATE_RESET_HALT) |
                               state_set(STATE_RELEASE);
    if (!sm_done) return state_set(STATE_RESET_WAIT);

    // POST may show for a cycle or two as the timeout posts the result
    return state_set(STATE_RESET_HALT) | (done_age < 4 ? state_set(STATE_POST) : '0);
  end
  if (!test_mode) return state_set(STATE_ISOLATE) | state_set(STATE_TEST_OFF);

  // Pattern loop
  if (cfg == null) return '1;
  pause_after = longint'((cfg.split_loads() ? 2 : 1) * cfg.length * cfg.shift_period() +
                         cfg.window() + 40);
  shifting    = (|chain_shift_en) || (scan_en && ticks > 0 && ticks < cfg.length);
  if (shifting) return state_set(STATE_LOAD);
  if (|capture_en) return state_set(STATE_CAPTURE);
  if (!pwr_grant && grant_low > pause_after && loads_at_fall <= cfg.patterns()) begin
    return state_set(STATE_PAUSE);
  end
  if (scan_en) begin
    return state_set(STATE_LOAD) | state_set(STATE_CAPTURE) | state_set(STATE_BOUNDARY) |
           state_set(STATE_DRAIN) | (pwr_grant ? '0 : state_set(STATE_PAUSE));
  end
  return state_set(STATE_INIT) | state_set(STATE_CAPTURE) | state_set(STATE_BOUNDARY) |
         state_set(STATE_DRAIN) | state_set(STATE_TEST_OFF) |
         (pwr_grant ? '0 : state_set(STATE_PAUSE));
endfunction

// Allowed codes of the last STATE_HISTORY cycles, from the ports
task automatic watch_state_ports();
  int unsigned ticks         = 0;
  int unsigned loads         = 0;
  int unsigned loads_at_fall = 0;
  longint      grant_low     = 0;
  longint      done_age      = 0;
  forever begin
    @(negedge clk);
    if (!isolate) loads = 0;
    if (!scan_en) ticks = 0;
    if (|chain_shift_en) begin
      if (ticks == 0) loads++;
      ticks++;
    end
    if (pwr_grant) begin
      grant_low = 0;
    end else begin
      if (grant_low == 0) loads_at_fall = loads;
      grant_low++;
    end
    done_age = sm_done ? done_age + 1 : 0;
    state_allowed[cycle%STATE_HISTORY]       = port_states(ticks, loads_at_fall, grant_low, done_age);
    state_allowed_cycle[cycle%STATE_HISTORY] = cycle;
  end
endtask

// One STATUS read, its state code checked against the ports around it
task automatic read_state(output bit [31:0] status, output bit [31:0] allowed);
  longint last;
  int unsigned code;
  apb.read_ok(REG_STATUS, status);
  last = apb.last_cycle;
  wait_cycles(STATE_AFTER + 1);
  allowed = '0;
  for (longint c = last - 2 - STATE_BEFORE; c <= last + STATE_AFTER; c++) begin
    if (state_allowed_cycle[c%STATE_HISTORY] != c) begin
      tb_error($sformatf("no port record of cycle %0d for the STATUS read", c));
      return;
    end
    allowed |= state_allowed[c%STATE_HISTORY];
  end
  code = status[16:12];
  if (!allowed[code]) begin
    tb_error($sformatf("STATUS.state %0d in the read ending in cycle %0d (seed %0d), the ports allow %s",
                       code, last, seed, state_list(allowed)));
  end else if ($onehot(allowed)) begin
    state_exact[code]++;
  end

  // Flags of the two states that carry one
  if (allowed == state_set(STATE_PAUSE) && !status[7]) begin
    tb_error($sformatf("STATUS %08h in the grant pause at cycle %0d, paused clear", status, last));
  end
  if (allowed == state_set(STATE_RESET_HALT) && !status[6]) begin
    tb_error($sformatf("STATUS %08h in the reset halt at cycle %0d, halted clear", status, last));
  end
endtask

task automatic read_state_while_busy(longint limit);
  bit [31:0] status;
  bit [31:0] allowed;
  longint    deadline = cycle + limit;
  while (sm_busy && cycle < deadline) read_state(status, allowed);
  if (sm_busy) tb_error($sformatf("still busy %0d cycles later", limit));
endtask

task automatic read_state_times(int unsigned reads);
  bit [31:0] status;
  bit [31:0] allowed;
  repeat (reads) read_state(status, allowed);
endtask

function automatic logic port_high(string name);
  case (name)
    "pwr_req_o":        return pwr_req;
    "quiesce_req_o":    return quiesce_req;
    "tile_reset_req_o": return tile_reset_req;
    "sm_done_o":        return sm_done;
    default:            return 1'b1;
  endcase
endfunction

// Reads STATUS until the named port rises
task automatic read_state_until(string name, longint limit);
  bit [31:0] status;
  bit [31:0] allowed;
  longint    deadline = cycle + limit;
  while (!port_high(name) && sm_busy && cycle < deadline) read_state(status, allowed);
  if (!port_high(name)) tb_error($sformatf("%s not seen within %0d cycles", name, limit));
endtask

// STATUS.state in every state that the ports hold long enough to read
task automatic test_status_state();
  amb_session_cfg session;
  longint         request_cycle;
  bit             posted;
  bit             withdrawn = 0;
  bit [31:0]      status;
  bit [31:0]      allowed;
  int unsigned    minimum[STATE_CODES] = '{default: 0};
  max_cycles = 1_000_000;
  fork
    watch_state_ports();
  join_none
  wait_cycles(STATE_BEFORE + 4);
  read_state_times(4);

  // Long loads, with both handshakes held at first and the grant withdrawn in load 2
  session = base_cfg(2, 3);
  session.length  = MAX_LEN;
  session.divider = 2'd3;
  place_or_fail(session);
  prepare_session(session);
  pmu.hold_off          = 1;
  bench.tile.withhold_quiesce = 1;
  start_session(SRC_APB, request_cycle);
  read_state_until("pwr_req_o", 200);
  read_state_times(8);
  pmu.hold_off = 0;
  read_state_until("quiesce_req_o", 200);
  read_state_times(8);
  bench.tile.withhold_quiesce = 0;
  while (sm_busy && cycle < request_cycle + session_limit(session)) begin
    read_state(status, allowed);
    if (!withdrawn && sb_load == 2 && sb_index >= int'(session.length / 2)) begin
      fork
        pmu.withdraw(session.length * session.shift_period() + session.window() + 300);
      join_none
      withdrawn = 1;
    end
  end
  if (!withdrawn) tb_error("session ended before load 2 was seen");
  wait_result(session_limit(session), posted);
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
  read_state_times(4);

  // Tile reset withheld past its timeout, then acknowledged
  session = base_cfg(1, 2);
  session.reset_timeout = 8;
  clear_results();
  prepare_session(session);
  bench.tile.withhold_reset = 1;
  start_session(SRC_APB, request_cycle);
  read_state_until("tile_reset_req_o", session_limit(session));
  read_state_until("sm_done_o", 400);
  read_state_times(8);
  check_early_result(SRC_APB);
  expect_logged(ERR_RESET_TIMEOUT);
  bench.tile.withhold_reset = 0;
  read_state_while_busy(200);
  read_state_times(4);

  // Every held state was read with its exact code
  minimum[STATE_IDLE]       = 8;
  minimum[STATE_PWR_WAIT]   = 4;
  minimum[STATE_QUIESCE]    = 4;
  minimum[STATE_LOAD]       = 20;
  minimum[STATE_PAUSE]      = 4;
  minimum[STATE_RESET_WAIT] = 4;
  minimum[STATE_RESET_HALT] = 4;
  foreach (minimum[code]) begin
    if (minimum[code] == 0) continue;
    tb_note($sformatf("state %0d: %0d exact reads", code, state_exact[code]));
    if (state_exact[code] < minimum[code]) begin
      tb_error($sformatf("state %0d read exactly %0d times, at least %0d expected", code,
                         state_exact[code], minimum[code]));
    end
  end
endtask

// ============================================================================
// Error log
// ============================================================================

// Refused starts and bisect requests from every port fill the log inside
// one session. A ninth error and the abort set only the overflow flag, a
// clear in the session has no effect, and a clear once idle empties the log.
task automatic test_err_log_full();
  amb_session_cfg session = base_cfg(INTERVALS < 8 ? INTERVALS : 8, 16);
  amb_session_cfg broken;
  longint         request_cycle;
  bit             posted;
  int unsigned    pulses;
  bit [31:0]      value;
  max_cycles = 4_000_000;
  session.divider = 3;
  ijtag_begin();
  prepare_session(session);
  clear_results();
  log_forget();
  check_error_log("after a clear");
  start_session(SRC_SM, request_cycle);
  wait_load(1);
  pulses = refused_pulses;

  // Seven refusals, then a start and a bisect request in one write, which log one entry
  for (int unsigned i = 0; i < REFUSED_COUNT; i++) begin
    refused_request(REFUSED_SOURCES[i], i >= REFUSED_STARTS);
    log_expect(ERR_START_REFUSED, 0, REFUSED_SOURCES[i]);
  end
  apb.write_ok(REG_CTRL, 32'h9);
  wait_cycles(4);
  log_expect(ERR_START_REFUSED, 0, SRC_APB);
  if (!sm_busy) tb_error("the session ended before the log was full");
  check_error_log("eight refusals in a session");
  apb.write_ok(REG_CTRL, 32'h4);
  check_error_log("after a clear in the session");

  // A ninth error and the abort are not stored
  refused_request(SRC_SM, 0);
  log_expect(ERR_START_REFUSED, 0, SRC_SM);
  check_error_log("nine refusals in a session");
  if (refused_pulses - pulses != 2) begin
    tb_error($sformatf("%0d sm_refused_o pulses for two refused sm_start_i", refused_pulses - pulses));
  end
  apb.read_ok(REG_IRQ_STATUS, value);
  if (!value[IRQ_REFUSED] || !value[IRQ_ERROR]) tb_error($sformatf("IRQ_STATUS %02h after the refusals", value));
  if (!sm_busy) tb_error("the session ended before the abort");
  abort_session(SRC_APB, request_cycle);
  log_expect(ERR_ABORT, SRC_APB, SRC_SM);
  wait_result(session_limit(session), posted);
  check_early_result(SRC_SM);
  check_error_log("after the aborted session");

  // Cleared while idle, the log takes the next error as its first entry
  apb.write_ok(REG_CTRL, 32'h4);
  log_forget();
  check_error_log("after a clear while idle");
  broken = broken_cfg(12);
  prepare_session(broken, 0);
  start_session(SRC_APB, request_cycle);
  wait_result(2000, posted);
  log_expect(ERR_CONFIG, 12, SRC_APB);
  check_error_log("one error after the clear");
endtask

// ============================================================================
// Error interrupt on a full log
// ============================================================================

// Error bit written off, then read back clear with irq_o low
task automatic clear_error_bit(string when);
  bit [31:0] value;
  apb.write_ok(REG_IRQ_STATUS, 32'(1 << IRQ_ERROR));
  wait_cycles(3);
  apb.read_ok(REG_IRQ_STATUS, value);
  if (value[IRQ_ERROR] || irq) tb_error($sformatf("%s: IRQ_STATUS %02h irq_o %0b after the error bit was cleared",
                                                  when, value, irq));
endtask

// Software counts on the error bit to tell it that the error state changed,
// so an error that only sets the overflow flag must set the bit again
task automatic expect_error_bit(string when, longint request_cycle);
  bit [31:0] value;
  wait_cycles(3);
  apb.read_ok(REG_IRQ_STATUS, value);
  tb_note($sformatf("%s: request in cycle %0d, IRQ_STATUS %02h read in cycle %0d, irq_o %0b", when,
                    request_cycle, value, apb.last_cycle, irq));
  if (!value[IRQ_ERROR] || !irq) begin
    tb_error($sformatf("%s (seed %0d, request in cycle %0d): IRQ_STATUS %02h irq_o %0b in cycle %0d, error bit and irq_o expected set",
                       when, seed, request_cycle, value, irq, apb.last_cycle));
  end
endtask

// A start that the configuration check refuses
task automatic refused_config(amb_session_cfg broken, int unsigned code, output longint request_cycle);
  bit posted;
  start_session(SRC_APB, request_cycle);
  wait_result(2000, posted);
  check_result(expected_result(1), SRC_APB);
  log_expect(ERR_CONFIG, code, SRC_APB);
endtask

// Eight configuration refusals fill the log and the error bit is cleared.
// A ninth refusal while idle, and later a start refused in a session, each
// only set the overflow flag and must set the error bit and irq_o again.
// The session then passes.
task automatic test_err_log_overflow_irq();
  amb_session_cfg broken = broken_cfg(12);
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 8);
  longint         request_cycle;
  bit             posted;
  max_cycles = 2_000_000;
  clear_results();
  log_forget();
  check_error_log("after a clear");
  apb.write_ok(REG_IRQ_ENABLE, 32'(1 << IRQ_ERROR));

  // Log filled while idle
  prepare_session(broken, 0);
  for (int unsigned i = 0; i < ERR_DEPTH; i++) refused_config(broken, 12, request_cycle);
  check_error_log("eight refusals");

  // Ninth refusal
  clear_error_bit("eight entries");
  refused_config(broken, 12, request_cycle);
  check_error_log("nine refusals");
  expect_error_bit("ninth refusal, overflow set by it", request_cycle);

  // Start refused in a session, with the overflow flag already set
  prepare_session(session);
  start_session(SRC_APB, request_cycle);
  wait_load(1);
  clear_error_bit("session running on a full log");
  if (!sm_busy) tb_error("the session ended before the refused start");
  sm_pulse_start(request_cycle);
  wait_cycles(4);
  log_expect(ERR_START_REFUSED, 0, SRC_SM);
  expect_error_bit("start refused in a session, overflow already set", request_cycle);
  wait_result(session_limit(session), posted);
  if (posted) begin
    check_result(expected_result(0), SRC_APB);
    check_complete_session();
  end
  check_error_log("after the session");
  apb.write_ok(REG_IRQ_ENABLE, 32'h0);
endtask

// ============================================================================
// Acknowledges held across rst_ni
// ============================================================================

// Rising edges of clk_i after rst_ni rises at which the power grant, the
// quiesce acknowledge and the tile-reset acknowledge are still high. Holds
// past about 130 edges outlast the programming, so the next start meets them.
localparam int unsigned ACK_HOLD_CASES = 11;
localparam int unsigned ACK_HOLDS[ACK_HOLD_CASES][3] = '{
  '{0, 0, 0},
  '{1, 1, 1},
  '{2, 2, 2},
  '{3, 3, 3},
  '{5, 6, 7},
  '{12, 30, 45},
  '{0, 2, 240},
  '{260, 1, 40},
  '{300, 320, 340},
  '{3, 0, 180},
  '{20, 20, 420}
};

// The last case keeps the tile-reset acknowledge high past the power timeout
localparam int unsigned ACK_HOLD_BUSY_CASE = ACK_HOLD_CASES - 1;

int unsigned ack_holds[3];
longint      ack_drop_cycle[3];

// Drops each held acknowledge after its count of rising edges, at a random
// phase before the next edge. A count of 0 drops it before the first edge.
task automatic drop_held_acks();
  int unsigned longest = 0;
  foreach (ack_holds[h]) if (ack_holds[h] > longest) longest = ack_holds[h];
  for (int unsigned edges = 0; edges <= longest; edges++) begin
    if (edges > 0) @(posedge clk);
    if (ack_holds[0] != edges && ack_holds[1] != edges && ack_holds[2] != edges) continue;
    if (edges == 0) #(rng.below(CLOCK_PS / 2 - 8) + 2);
    else #(rng.below(CLOCK_PS - 8) + 2);
    if (ack_holds[0] == edges) pmu.release_hold();
    if (ack_holds[1] == edges) bench.tile.release_quiesce_hold();
    if (ack_holds[2] == edges) bench.tile.release_reset_hold();
    foreach (ack_holds[h]) if (ack_holds[h] == edges) ack_drop_cycle[h] = cycle;
  end
endtask

function automatic bit acks_held();
  return pmu.hold_high || bench.tile.hold_quiesce_high || bench.tile.hold_reset_high;
endfunction

// rst_ni falls just after the tile acknowledged reset, before the block
// has seen it, and rises at a falling edge together with the setup of an
// APB access, so that the access starts in the first cycle after the reset
task automatic reset_with_acks_held(int unsigned cycles, bit write_first, int unsigned length);
  apb_result_t result;
  #(rng.below(CLOCK_PS / 2 - 8) + 2);
  if (!(sm_busy && isolate && pwr_req && quiesce_req && tile_reset_req && pwr_grant && quiesce_ack &&
        tile_reset_ack)) begin
    tb_error("rst_ni fell outside the tile-reset wait with all three acknowledges high");
  end
  rst_n = 1'b0;
  run_model.reset();
  gold_model.reset();
  sb_active              = 0;
  checkers.window_checks = 0;
  checkers.quiet_from    = -1;
  tester.disarm();
  repeat (cycles) @(posedge clk);

  fork
    begin
      @(negedge clk);
      rst_n <= 1'b1;
      drop_held_acks();
    end
    begin
      @(negedge clk);
      @(posedge clk);
      #1;
      if (!(apb_bus.psel && !apb_bus.penable)) begin
        tb_error("the APB access did not start in the first cycle after rst_ni rose");
      end
    end
  join_none

  if (write_first) apb.access(1'b1, REG_LENGTH, 32'(length), 4'b1111, result);
  else apb.access(1'b0, REG_ID, '0, 4'b0000, result);
  if (!result.done || result.slverr) tb_error("the first APB access after rst_ni failed");
  if (!write_first && result.rdata != SPEC_ID) begin
    tb_error($sformatf("ID %08h in the first access after rst_ni", result.rdata));
  end
endtask

// A reset in the tile-reset wait of a session, with the power grant, the
// quiesce acknowledge and the tile-reset acknowledge held high across it.
// The checkers flag a request that rises before an edge has sampled its
// acknowledge low. The next session is programmed from the first cycle
// after the reset, waits in HS_WAIT while an acknowledge stays high and
// ends with the model's signatures.
task automatic test_reset_acks_high();
  max_cycles = 4_000_000;
  apb.idle_max = 0;
  for (int unsigned n = 0; n < ACK_HOLD_CASES; n++) begin
    amb_session_cfg session = keyon_cfg(2, 3, rng.below(2));
    source_e        source  = pick_source();
    bit             busy_case = n == ACK_HOLD_BUSY_CASE;
    sig_t           stored[$];
    longint         request_cycle;
    bit             posted;
    bit [31:0]      status;
    int unsigned    requests;
    int unsigned    held_reads;
    int unsigned    wait_reads;
    prepare_session(session);
    clear_results();

    // The tile-reset acknowledge is held back, then every acknowledge stays high
    bench.tile.withhold_reset = 1;
    start_session(source, request_cycle);
    while (sm_busy && !tile_reset_req) @(negedge clk);
    wait_cycles(rng.below(8));
    pmu.hold_high          = 1;
    bench.tile.hold_quiesce_high = 1;
    bench.tile.hold_reset_high   = 1;
    bench.tile.withhold_reset    = 0;
    while (sm_busy && !tile_reset_ack) @(negedge clk);
    foreach (ack_holds[h]) begin
      ack_holds[h]      = ACK_HOLDS[n][h];
      ack_drop_cycle[h] = -1;
    end
    reset_with_acks_held(rng.range(1, 4), n % 2, session.length);

    // Registers again, the store kept its seeds, masks and goldens
    if (busy_case) session.pwr_timeout = 4;
    program_registers(apb, session);
    stored = golden;
    make_cut_known();
    compute_goldens();
    if (golden != stored) begin
      tb_note("goldens differ from the CUT state after the reset, rewritten");
      foreach (golden[k]) store.put_sig(session.gold_base, k, golden[k]);
      for (int unsigned w = 0; w < golden.size() * MW; w++) store_put(session.gold_base + w);
    end

    // The start meets the held acknowledges in the longer cases. The state
    // reads CHECK for the few cycles of the check, then HS_WAIT, and POST
    // once the power timeout has ended the wait.
    requests   = pmu.requests;
    held_reads = 0;
    wait_reads = 0;
    start_session(source, request_cycle);
    while (sm_busy && acks_held()) begin
      apb.read_ok(REG_STATUS, status);
      if (!acks_held()) break;
      held_reads++;
      wait_reads += status[16:12] == STATE_HS_WAIT;
      if (!status[0] || pwr_req ||
          !(status[16:12] inside {STATE_CHECK, STATE_HS_WAIT} || (busy_case && status[16:12] == STATE_POST))) begin
        tb_error($sformatf("case %0d: STATUS %08h pwr_req_o %0b while an acknowledge of the reset session is high",
                           n, status, pwr_req));
        break;
      end
    end
    if (held_reads >= 10 && wait_reads == 0) begin
      tb_error($sformatf("case %0d: STATUS.state never HS_WAIT in %0d reads while an acknowledge was held", n,
                         held_reads));
    end
    tb_note($sformatf("case %0d: holds %0d %0d %0d edges, %0d reads after the start met them (%0d HS_WAIT), first access a %s",
                      n, ack_holds[0], ack_holds[1], ack_holds[2], held_reads, wait_reads,
                      n % 2 ? "write" : "read"));

    // Past the power timeout the session gives up at step 3
    if (busy_case) begin
      wait_result(2000, posted);
      check_result(expected_result(1), source);
      expect_logged(ERR_HANDSHAKE_BUSY, 0, source);
      if (pmu.requests != requests || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
        tb_error("a request rose while the tile-reset acknowledge of the reset session was high");
      end
      wait (!bench.tile.hold_reset_high);
      wait_cycles(8);
      clear_results();
      session.pwr_timeout = 16'h0100;
      apb.write_ok(REG_TIMEOUT0, {16'(session.quiesce_timeout), 16'(session.pwr_timeout)});
      run_prepared(source);
    end else begin
      wait_result(session_limit(session), posted);
      if (!posted) continue;
      check_result(expected_result(0), source);
      check_complete_session();
    end
    foreach (ack_drop_cycle[h]) begin
      if (ack_drop_cycle[h] < 0) tb_error($sformatf("case %0d: held acknowledge %0d never dropped", n, h));
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_test(string name);
  case (name)
    "smoke":              test_smoke();
    "keyon_short":        test_keyon_short();
    "keyon_full":         test_keyon_full();
    "rand_cfg":           test_rand_cfg();
    "mask_every_pattern": test_mask_every_pattern();
    "back_to_back":       test_back_to_back();
    "reseed_last":        test_reseed_last();
    "hold_extremes":      test_hold_extremes();
    "longest_held":       test_longest_held();
    "abort_random":       test_abort_random();
    "abort_double_pulse": test_abort_double_pulse();
    "abort_final_unload": test_abort_final_unload();
    "abort_handshake":    test_abort_handshake();
    "clear_mid_session":  test_clear_mid_session();
    "fault_stuck":        test_fault_stuck();
    "fault_last_slice":   test_fault_last_slice();
    "config_errors":      test_config_errors();
    "start_busy":         test_start_busy(0);
    "start_busy_tdr":     test_start_busy(1);
    "reset_mid_session":  test_reset_mid_session();
    "reset_mid_apb":      test_reset_mid_apb();
    "reset_ack_pending":  test_reset_ack_pending();
    "reset_acks_high":    test_reset_acks_high();
    "err_log_full":       test_err_log_full();
    "err_log_overflow_irq": test_err_log_overflow_irq();
    "apb_rules":          test_apb_rules();
    "reset_timeout":      test_reset_timeout();
    "handshake_race":     test_handshake_race();
    "grant_withdraw":     test_grant_withdraw();
    "toggle_k":           test_toggle_k(1, 4);
    "toggle_k1":          test_toggle_k(1, 1);
    "toggle_k2":          test_toggle_k(2, 2);
    "toggle_k3":          test_toggle_k(3, 3);
    "toggle_k4":          test_toggle_k(4, 4);
    "toggle_hold":        test_toggle_hold();
    "tdr":                test_tdr();
    "topup":              test_topup();
    "topup_cubes":        test_topup_cubes();
    "topup_store_pins":   test_topup_store_pins();
    "topup_starve":       test_topup_starve();
    "topup_throughput":   test_topup_throughput();
    "topup_abort":        test_topup_abort();
    "topup_reset":        test_topup_reset();
    "reset_short_pulse":  test_reset_short_pulse();
    "bist_after_topup":   test_bist_after_topup();
    "sig_unload":         test_sig_unload();
    "sig_unload_full":    test_sig_unload_full();
    "register_readback":  test_register_readback();
    "idle_commands":      test_idle_commands();
    "start_same_cycle":   test_start_same_cycle();
    "watchdog":           test_watchdog();
    "watchdog_wide_counts": run_watchdog_test(name);
    "ctrl_multi":         test_ctrl_multi();
    "abort_at_post":      test_abort_at_post();
    "overhead_worst":     test_overhead_worst();
    "shape_sweep":        test_shape_sweep();
    "abort_states":       test_abort_states();
    "status_state":       test_status_state();
    "diag", "diag_good", "diag_stream", "diag_bisect": run_diag_test(name);
    "store_contention", "apb_tdr_same_cycle", "refusal_meets_error", "halt_release",
        "tdr_store_locked", "abort_pulse_sweep", "irq_set_and_clear", "ctrl_order", "start_idle_edge",
        "abort_at_early_end", "abort_while_halted", "tdr_in_reset": run_cov_test(name);
    "los_groups", "los_hold", "los_config", "los_abort_window", "los_topup", "los_topup_throughput",
        "se_pipe_modes", "keyon_los_short", "keyon_los_full": run_los_test(name);
    "tp_phases", "tp_single", "tp_masks", "tp_back_to_back", "tp_topup", "tp_abort", "tp_reset",
        "tp_pause_watchdog", "tp_config", "tp_registers", "tp_abort_remote": run_tp_test(name);
    "ijtag_registers", "ijtag_locked", "ijtag_session", "ijtag_abort", "ijtag_timing",
        "ijtag_orders", "ijtag_resets", "ijtag_meet", "ijtag_starts", "ijtag_status",
        "ijtag_commands": run_ijtag_test(name);
    "register_map":       test_register_map();
    "bisect_found", "bisect_table", "bisect_config", "bisect_ends", "bisect_reseed", "bisect_hold",
        "bisect_modes", "bisect_tp", "bisect_abort", "bisect_grant", "bisect_sources",
        "bisect_locked", "bisect_reset", "bisect_err_log_full", "bisect_timeouts",
        "bisect_watchdog_replay", "bisect_watchdog_gap", "bisect_abort_post", "bisect_start_meet",
        "bisect_tp_replays", "bisect_tp_abort", "bisect_tp_drain_abort":
        run_bisect_test(name);
    "pwr_units_check":    run_pwr_test(name);
    "regs_strobes", "regs_refused", "regs_clear_idle", "regs_start_stalls", "regs_sm_reset",
        "regs_config_refused", "regs_acting_cycle", "regs_stalls_clear",
        "regs_ctrl_strobe_busy": run_regs_test(name);
    "meet_bisect_idle", "meet_start_busy", "meet_watchdog_post", "meet_inject", "meet_grant_timeout",
        "meet_abort_tile": run_meet_test(name);
    "inject_keyon", "inject_shadow", "inject_store_lanes", "inject_reg", "inject_reset", "upset_timing",
        "upset_smask", "upset_smask_boundary", "upset_buffers", "upset_store_regions",
        "upset_shadow_regs", "store_reads_in_regions": run_parity_test(name);
    "result_hold", "meet_store_lock", "bisect_los_replay_end": run_rule_test(name);
    default:              tb_error($sformatf("unknown test %s", name));
  endcase
endtask
