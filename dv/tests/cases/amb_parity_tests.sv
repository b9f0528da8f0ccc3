// ============================================================================
// amb_parity_tests.sv : store and configuration parity, with injection
// ============================================================================

// ============================================================================
// Injection bits and register indices
// ============================================================================

localparam int unsigned INJECT_EVEN_BIT   = 4;
localparam int unsigned INJECT_ODD_BIT    = 5;
localparam int unsigned INJECT_REG_BIT    = 6;
localparam int unsigned INJECT_SHADOW_BIT = 7;
localparam int unsigned PENDING_LSB       = 17;

localparam int unsigned CODE_PORT = 0;

function automatic int unsigned reg_index(bit [15:0] address);
  return address / 4;
endfunction

// ERR_STORE_PARITY detail of a sequencer reader (READER_x) or a port (CODE_PORT)
function automatic int store_detail(int code, int unsigned word, int unsigned lane);
  return (code << 13) | (lane << 12) | (word & 12'hFFF);
endfunction

function automatic int reader_detail(int unsigned reader, int unsigned word, int unsigned lane);
  return store_detail(reader + 1, word, lane);
endfunction

function automatic int check_parity_detail(int unsigned index);
  return (index << 8) | CHECK_PARITY;
endfunction

// Every mapped programming register of the build, by index
function automatic void programming_indices(ref int unsigned indices[$]);
  bit [15:0] fixed[$] = '{REG_MODE, REG_LENGTH, REG_CAPTURE, REG_SHAPE, REG_HOLD, REG_PATTERNS,
                          REG_RESEED, REG_TOPUP, REG_TIMEOUT0, REG_TIMEOUT1, REG_WATCHDOG,
                          REG_SEED_BASE, REG_GOLD_BASE, REG_DUMP_BASE, REG_SMASK_BASE, REG_PMASK_BASE,
                          REG_PMASK_COUNT, REG_STREAM_BASE, REG_STREAM_WORDS, REG_TP_PHASES, REG_POWER,
                          REG_BISECT, REG_BISECT_BASE};
  indices.delete();
  foreach (fixed[i]) indices.push_back(reg_index(fixed[i]));
  for (int unsigned n = 0; n < 4; n++) indices.push_back(reg_index(16'(REG_POLY0 + 4 * n)));
  for (int unsigned j = 0; j < PHASES; j++) begin
    indices.push_back(reg_index(16'(REG_TP_START0 + 4 * j)));
    for (int unsigned w = 0; w < 2; w++) begin
      indices.push_back(reg_index(16'(REG_TP_CTRL0 + 8 * j + 4 * w)));
      indices.push_back(reg_index(16'(REG_TP_OBS0 + 8 * j + 4 * w)));
    end
  end
endfunction

// ============================================================================
// Upsets
// ============================================================================

function automatic bit [33:0] lane_image(int unsigned word, int unsigned lane);
  return probes.lane_image(word, lane);
endfunction

task automatic flip_store(int unsigned word, int unsigned lane, int unsigned position);
  probes.flip_store(word, lane, position);
endtask

// A random data bit of the lane, or one of its parity bits
function automatic int unsigned upset_position();
  return rng.chance(15) ? 32 + rng.below(2) : rng.below(32);
endfunction

// Fields of the MODE and CAPTURE shadow that time the scan and capture
// enables
localparam int unsigned TIMING_DOUBLE_PULSE = 0;
localparam int unsigned TIMING_STAGGER      = 1;
localparam int unsigned TIMING_LOS          = 2;
localparam int unsigned TIMING_GROUPS       = 3;
localparam int unsigned TIMING_SETTLE       = 4;
localparam int unsigned TIMING_DEAD         = 5;
localparam int unsigned TIMING_GAP          = 6;
localparam int unsigned TIMING_DIVIDER      = 7;
localparam int unsigned TIMING_FIELDS       = 8;

function automatic string timing_name(int unsigned field);
  case (field)
    TIMING_DOUBLE_PULSE: return "double pulse";
    TIMING_STAGGER:      return "stagger";
    TIMING_LOS:          return "launch on shift";
    TIMING_GROUPS:       return "group enables";
    TIMING_SETTLE:       return "settle";
    TIMING_DEAD:         return "dead";
    TIMING_GAP:          return "gap";
    default:             return "divider";
  endcase
endfunction

function automatic int unsigned timing_register(int unsigned field);
  return field <= TIMING_GROUPS || field == TIMING_DIVIDER ? reg_index(REG_MODE) : reg_index(REG_CAPTURE);
endfunction

// Register bit of a field, position choosing among the field's bits
function automatic int unsigned timing_bit(int unsigned field, int unsigned position);
  case (field)
    TIMING_DOUBLE_PULSE: return 4;
    TIMING_STAGGER:      return 5;
    TIMING_LOS:          return 6;
    TIMING_GROUPS:       return 16 + position % GROUPS;
    TIMING_SETTLE:       return position % 4;
    TIMING_DEAD:         return 4 + position % 4;
    TIMING_GAP:          return 8 + position % 4;
    default:             return 2 + position % 2;
  endcase
endfunction

task automatic flip_timing(int unsigned field, int unsigned position);
  probes.flip_shadow(timing_register(field), timing_bit(field, position));
endtask

// ============================================================================
// Ports
// ============================================================================

function automatic string port_name(source_e source);
  case (source)
    SRC_TDR:   return "TDR";
    SRC_IJTAG: return "1687 client";
    SRC_SM:    return "safety manager";
    default:   return "APB";
  endcase
endfunction

// Register write through APB, the TDR or the 1687 client
task automatic port_write(source_e port, bit [15:0] address, bit [31:0] data);
  longint update_cycle;
  case (port)
    SRC_TDR: begin
      tdr_write(address, data, update_cycle);
      wait_cycles(4);
    end
    SRC_IJTAG: ijtag_write(address, data);
    default:   apb.write_ok(address, data);
  endcase
endtask

task automatic port_inject(source_e port, bit [31:0] bits);
  port_write(port, REG_CTRL, bits);
endtask

task automatic check_pending(bit [3:0] expected, string when);
  bit [31:0] status;
  apb.read_ok(REG_STATUS, status);
  if (status[PENDING_LSB+:4] != expected) begin
    tb_error($sformatf("%s: STATUS %08h, injection bits 20:17 %04b, expected %04b", when, status,
                       status[PENDING_LSB+:4], expected));
  end
endtask

function automatic bit [15:0] lane_address(int unsigned word, int unsigned lane);
  return 16'(STORE_WINDOW + 8 * word + 4 * lane);
endfunction

task automatic port_store_write(source_e port, int unsigned word, int unsigned lane, bit [31:0] data);
  port_write(port, lane_address(word, lane), data);
endtask

// Store lane read through a port that must flag the parity error, with the
// word as read. The TDR and the client bring the data out with a second
// scan, which shifts in the same read and performs it again, so a failing
// lane read there is logged twice.
task automatic port_store_read_error(source_e port, int unsigned word, int unsigned lane,
                                     bit [31:0] expected, bit error_expected);
  bit [15:0]   address = lane_address(word, lane);
  bit [31:0]   data;
  bit          error;
  int unsigned reads   = port == SRC_APB ? 1 : 2;
  case (port)
    SRC_TDR: begin
      tdr_read(address, data, error);
      wait_cycles(18);
    end
    SRC_IJTAG: begin
      ijtag_do({"iWrite cmd_address ", ijtag_hex(address), "\niWrite cmd_write 0\n",
                "iWrite cmd_data 0\niWrite cmd_error 0\niApply\niRunLoop 16\n",
                "iRead cmd_data ", ijtag_hex(expected), "\niRead cmd_address ", ijtag_hex(address),
                "\niRead cmd_write 0\n", $sformatf("iRead cmd_error %0d\n", error_expected), "iApply"});
      data  = expected;
      error = error_expected;
    end
    default: apb.read(address, data, error);
  endcase
  if (error != error_expected || data != expected) begin
    tb_error($sformatf("%s read of word %0d lane %0d: %08h error %0b, expected %08h error %0b",
                       port_name(port), word, lane, data, error, expected, error_expected));
  end
  if (error_expected) begin
    repeat (reads) log_expect(ERR_STORE_PARITY, store_detail(CODE_PORT, word, lane), port);
    coverage.sample_parity_end(ERR_STORE_PARITY, store_detail(CODE_PORT, word, lane), 0);
  end
endtask

// Stored parity of a lane against its data, with the inverted bits given
function automatic void check_lane_image(int unsigned word, int unsigned lane, bit [1:0] inverted,
                                         string when);
  bit [33:0] image = lane_image(word, lane);
  if (image[33:32] != (lane_parity(image[31:0]) ^ inverted)) begin
    tb_error($sformatf("%s: word %0d lane %0d stored as %09h, parity %02b expected with %02b inverted",
                       when, word, lane, image, lane_parity(image[31:0]) ^ inverted, inverted));
  end
endfunction

// ============================================================================
// Endings
// ============================================================================

// A session that will end on a parity error at a cycle the test does not
// know exactly, so the load and window checks that assume a whole session
// are turned off
task automatic start_parity_session(source_e source, output longint request_cycle);
  start_session(source, request_cycle);
  checkers.window_checks = 0;
endtask

// Result of a session that ended on a parity error: no pass or fail, only
// the intervals compared before it in the fail map and the dump, and the
// log as the test expects it
task automatic expect_parity_session(source_e source, int code, int detail, int compared = -1,
                                     bit with_log = 1);
  bit       posted;
  outcome_t outcome;
  wait_result(session_limit(cfg), posted);
  if (!posted) return;
  outcome = expected_result(1);
  if (compared >= 0 && int'(outcome.intervals_done) > compared) outcome.intervals_done = compared;
  if (outcome.fail_interval >= int'(outcome.intervals_done)) outcome.fail_interval = -1;
  outcome.result = outcome.fail_interval >= 0 ? RESULT_FAIL : RESULT_INCOMPLETE;
  check_result(outcome, source);
  if (sm_pass || sm_fail) tb_error($sformatf("sm_pass_o %0b sm_fail_o %0b after a parity error", sm_pass, sm_fail));
  if (sb_mismatches > 0) tb_error($sformatf("%0d ticks differ from the model", sb_mismatches));
  if (with_log) begin
    string ending = "configuration parity";
    if (code == ERR_STORE_PARITY) ending = "store parity";
    log_expect(code, detail, source);
    check_error_log({"after the session ended on ", ending});
  end
  coverage.sample_parity_end(code, detail, 0);
endtask

// Bisection run that must end with cause 6 and leave the session's results
task automatic expect_parity_run(source_e source, int code, int detail, int replays = -1);
  kept_state_t earlier;
  longint      request_cycle;
  bit          posted;
  bit [31:0]   value;
  read_kept(earlier, 0);
  start_bisect(source, request_cycle);
  checkers.window_checks = 0;
  wait_bisect(run_limit(cfg), posted);
  if (!posted) return;
  apb.read_ok(REG_BISECT_STATUS, value);
  if (value[0] || !value[1] || value[4:2] != BISECT_PARITY || (replays >= 0 && int'(value[12:8]) != replays)) begin
    tb_error($sformatf("BISECT_STATUS %08h after a run with a parity error, cause %0d expected%s", value,
                       BISECT_PARITY, replays >= 0 ? $sformatf(" after %0d replays", replays) : ""));
  end
  apb.read_ok(REG_BISECT_PATTERN, value);
  if (value != 0) tb_error($sformatf("BISECT_PATTERN %08h after a run that ended on parity", value));
  for (int unsigned w = 0; w < 4; w++) begin
    apb.read_ok(16'(REG_BISECT_SIG0 + 4 * w), value);
    if (value != 0) tb_error($sformatf("BISECT_SIG%0d %08h after a run that ended on parity", w, value));
  end
  check_kept(earlier, log_entry(code, detail, source), 0);
  if (sb_mismatches > 0) tb_error($sformatf("%0d ticks of the run differ from the model", sb_mismatches));
  log_expect(code, detail, source);
  coverage.sample_parity_end(code, detail, 1);
  coverage.sample_run(BISECT_PARITY, cfg.capture_mode(), int'(cfg.interval_length), 0);
endtask

// Nothing asserted at the tile from the request to the result
task automatic expect_nothing_asserted(string when);
  if (pmu.requests != 0 || bench.tile.quiesce_requests != 0 || bench.tile.isolations != 0) begin
    tb_error($sformatf("%s: %0d power, %0d quiesce and %0d isolation requests", when, pmu.requests,
                       bench.tile.quiesce_requests, bench.tile.isolations));
  end
endtask

task automatic fresh_log();
  clear_results();
  log_forget();
endtask

// A short session on every build, X chains masked, one seed
function automatic amb_session_cfg parity_cfg(int unsigned intervals, int unsigned interval_length);
  amb_session_cfg session = base_cfg(intervals, interval_length);
  session.length = BASE_LENGTH;
  return session;
endfunction

// Moves the static mask to a word of the bank given near the top of the
// store, clear of the regions that place_regions lays out from word 0
function automatic int unsigned move_smask(amb_session_cfg session, int unsigned bank);
  session.smask_base = STORE_WORDS - 4 + bank;
  return session.smask_base;
endfunction

// ============================================================================
// I1: store injection, then the key-on session
// ============================================================================

task automatic test_inject_keyon();
  amb_session_cfg session = keyon_cfg(2, 4, 0);
  int unsigned    word;
  bit [31:0]      data;
  max_cycles = 2_000_000;
  prepare_session(session);
  word = cfg.gold_base;
  data = store.words[word][31:0];
  fresh_log();

  // Each bit alone, then both
  for (int unsigned bits = 1; bits <= 3; bits++) begin
    apb.write_ok(REG_CTRL, 32'(bits) << INJECT_EVEN_BIT);
    check_pending(4'(bits), "store injection set");
    apb.store_write(word, store.words[word]);
    check_pending(4'd0, "after the injected golden write");
    check_lane_image(word, 0, 2'(bits), "injected golden");
    check_lane_image(word, 1, 2'b00, "other lane of the injected golden");
    port_store_read_error(SRC_APB, word, 0, data, 1);
    port_store_read_error(SRC_APB, word, 1, store.words[word][63:32], 0);
    store_put(word);
    port_store_read_error(SRC_APB, word, 0, data, 0);
  end
  check_error_log("after the injection test");

  // The key-on session starts and passes on the rewritten golden
  fresh_log();
  run_prepared(SRC_SM);
  check_error_log("after the key-on session");
endtask

// ============================================================================
// I2: shadow injection
// ============================================================================

task automatic shadow_injected_session(int unsigned index, source_e source, bit names_register);
  longint request_cycle;
  longint idle_cycle;
  bit     posted;
  fresh_log();
  apb.write_ok(REG_CTRL, (32'(index) << 8) | (32'd1 << INJECT_SHADOW_BIT));
  check_pending(4'b1000, $sformatf("shadow injection of register %02h set", index));
  pmu.requests = 0;
  bench.tile.clear_counts();
  if (!names_register) begin
    run_prepared(source);
    check_pending(4'b0000, "after the shadow load");
    return;
  end
  start_parity_session(source, request_cycle);
  wait_idle(400, idle_cycle);
  expect_nothing_asserted($sformatf("shadow injection of register %02h", index));
  if (idle_cycle - request_cycle > 64 + 8) begin
    tb_error($sformatf("idle %0d cycles after the start with a shadow parity error", idle_cycle - request_cycle));
  end
  expect_parity_session(source, ERR_CONFIG_PARITY, index);
  check_pending(4'b0000, "after the shadow load");
endtask

task automatic test_inject_shadow();
  amb_session_cfg session = parity_cfg(2, 2);
  int unsigned    indices[$];
  int unsigned    index;
  longint         request_cycle;
  max_cycles = 3_000_000;
  prepare_session(session);

  // Every programming register of the build, then an index that names none
  programming_indices(indices);
  foreach (indices[i]) shadow_injected_session(indices[i], rng.chance(50) ? SRC_SM : SRC_APB, 1);
  shadow_injected_session(8'h3F, SRC_APB, 0);

  // Written through the TDR and the client, then a bisection run
  ijtag_begin();
  foreach (indices[i]) begin
    source_e port = i % 2 ? SRC_IJTAG : SRC_TDR;
    if (i % 7 != 0) continue;
    fresh_log();
    port_inject(port, (32'(indices[i]) << 8) | (32'd1 << INJECT_SHADOW_BIT));
    check_pending(4'b1000, {"shadow injection from the ", port_name(port)});
    pmu.requests = 0;
    bench.tile.clear_counts();
    start_parity_session(SRC_APB, request_cycle);
    expect_parity_session(SRC_APB, ERR_CONFIG_PARITY, indices[i]);
    expect_nothing_asserted("shadow injection through a port");
  end

  index = reg_index(REG_SHAPE);
  fresh_log();
  run_prepared(SRC_APB);
  prepare_bisect(0);
  apb.write_ok(REG_CTRL, (32'(index) << 8) | (32'd1 << INJECT_SHADOW_BIT));
  pmu.requests = 0;
  bench.tile.clear_counts();
  expect_parity_run(SRC_APB, ERR_CONFIG_PARITY, index, 0);
  expect_nothing_asserted("shadow injection before a bisection run");
  check_pending(4'b0000, "after the run's shadow load");
endtask

// ============================================================================
// I3: store injection on each lane of both banks from each port
// ============================================================================

task automatic test_inject_store_lanes();
  source_e        ports[3] = '{SRC_APB, SRC_TDR, SRC_IJTAG};
  amb_session_cfg session;
  int unsigned    runs = 0;
  max_cycles = 6_000_000;
  ijtag_begin();
  foreach (ports[p]) begin
    for (int unsigned bank = 0; bank < 2; bank++) begin
      for (int unsigned lane = 0; lane < 2; lane++) begin
        for (int unsigned parity = 0; parity < 2; parity++) begin
          int unsigned word;
          bit [31:0]   data;
          longint      request_cycle;
          source_e     start_source = rng.chance(50) ? SRC_SM : SRC_APB;
          string       where = $sformatf("%s bank %0d lane %0d %s bit", port_name(ports[p]), bank, lane,
                                         parity ? "odd" : "even");

          // Static mask placed in the bank, written with one parity bit inverted
          session = parity_cfg(2, 1);
          word    = move_smask(session, bank);
          prepare_session(session);
          data = store.words[word][32*lane+:32];
          fresh_log();
          port_inject(ports[p], 32'd1 << (INJECT_EVEN_BIT + parity));
          check_pending(4'(1 << parity), {where, ", injection set"});
          port_store_write(ports[p], word, lane, data);
          check_pending(4'd0, {where, ", after the store write"});
          check_lane_image(word, lane, 2'(1 << parity), where);
          check_lane_image(word, 1 - lane, 2'b00, {where, ", other lane"});

          // Read back from APB and the port that wrote it
          port_store_read_error(SRC_APB, word, lane, data, 1);
          port_store_read_error(SRC_APB, word, 1 - lane, store.words[word][32*(1-lane)+:32], 0);
          if (ports[p] != SRC_APB) port_store_read_error(ports[p], word, lane, data, 1);
          check_error_log({where, ", after the reads"});

          // A session reads it
          start_parity_session(start_source, request_cycle);
          expect_parity_session(start_source, ERR_STORE_PARITY,
                                reader_detail(READER_SMASK, word, lane));

          // And a bisection run, on one parity bit of each lane
          if (parity == p % 2) begin
            runs++;
            prepare_bisect(0);
            expect_parity_run(ports[p] == SRC_SM ? SRC_APB : ports[p], ERR_STORE_PARITY,
                              reader_detail(READER_SMASK, word, lane));
          end
          store_put(word);
          check_lane_image(word, lane, 2'b00, {where, ", rewritten"});
        end
      end
    end
  end

  // Table words in both banks, injected and then read by a run
  for (int unsigned bank = 0; bank < 2; bank++) begin
    int unsigned word;
    session = parity_cfg(2, 1);
    prepare_session(session);
    fresh_log();
    run_prepared(SRC_APB);
    prepare_bisect(0, STORE_WORDS - 8 + bank);
    word = cfg.bisect_base;
    apb.write_ok(REG_CTRL, 32'd1 << (INJECT_EVEN_BIT + bank));
    apb.store_write(word, store.words[word]);
    check_lane_image(word, 0, 2'(1 << bank), "injected table word");
    expect_parity_run(SRC_APB, ERR_STORE_PARITY, reader_detail(READER_TABLE, word, 0));
    store_put(word);
  end
  tb_note($sformatf("%0d injected words read by a session, %0d by a run", 24, runs + 2));
endtask

// ============================================================================
// Register injection
// ============================================================================

task automatic test_inject_reg();
  source_e        ports[3] = '{SRC_APB, SRC_TDR, SRC_IJTAG};
  bit [15:0]      targets[3] = '{REG_LENGTH, REG_TP_PHASES, REG_POLY0};
  amb_session_cfg session = parity_cfg(1, 2);
  bit             slverr;
  bit [31:0]      value;
  max_cycles = 3_000_000;
  ijtag_begin();
  prepare_session(session);
  foreach (ports[p]) begin
    int unsigned index = reg_index(targets[p]);
    longint      request_cycle;
    bit          posted;
    fresh_log();
    port_inject(ports[p], 32'd1 << INJECT_REG_BIT);
    check_pending(4'b0100, {"register injection from the ", port_name(ports[p])});

    // A refused write does not take it
    apb.write(16'h00E0, 32'h1, slverr);
    if (!slverr) tb_error("write to an unmapped register completed");
    check_pending(4'b0100, "after a refused write");

    apb.read_ok(targets[p], value);
    port_write(ports[p], targets[p], value);
    check_pending(4'b0000, {"after the injected write from the ", port_name(ports[p])});

    // The start is refused by the configuration check with the register index.
    // Shadow flops upset before it still mismatch in the cycle of the
    // refusal, which posts the refusal alone.
    probes.flip_shadow(reg_index(REG_MODE), 32);
    probes.flip_shadow(reg_index(REG_SHAPE), 32);
    pmu.requests = 0;
    bench.tile.clear_counts();
    start_session(SRC_APB, request_cycle);
    wait_result(2000, posted);
    expect_nothing_asserted("start refused on register parity");
    check_result(expected_result(1), SRC_APB);
    log_expect(ERR_CONFIG, check_parity_detail(index), SRC_APB);
    check_error_log("after the refused start");
    coverage.sample_parity_end(ERR_CONFIG, check_parity_detail(index), 0);

    // Bisect requests are refused alike
    apb.write_ok(REG_CTRL, 32'h8);
    wait_cycles(8);
    apb.read_ok(REG_BISECT_STATUS, value);
    if (value[4:2] != BISECT_REFUSED) tb_error($sformatf("BISECT_STATUS %08h, refused expected", value));
    log_expect(ERR_CONFIG, check_parity_detail(index), SRC_APB);

    // Rewritten, the next start passes
    apb.read_ok(targets[p], value);
    apb.write_ok(targets[p], value);
    fresh_log();
    run_prepared(SRC_APB);
  end

  // A byte write stores the parity of the whole register
  fresh_log();
  apb.write_ok(REG_CTRL, 32'd1 << INJECT_REG_BIT);
  begin
    apb_result_t result;
    apb.access(1'b1, REG_CAPTURE, session.capture_word(), 4'b0001, result);
  end
  check_pending(4'b0000, "after an injected byte write");
  apb.write_ok(REG_CTRL, 32'h1);
  wait_cycles(8);
  log_expect(ERR_CONFIG, check_parity_detail(reg_index(REG_CAPTURE)), SRC_APB);
  check_error_log("after a start on an injected byte write");
  apb.write_ok(REG_CAPTURE, session.capture_word());
  fresh_log();
  run_prepared(SRC_APB);
endtask

// ============================================================================
// Resets with injection bits pending
// ============================================================================

task automatic test_inject_reset();
  amb_session_cfg session = parity_cfg(1, 2);
  int unsigned    word;
  bit [31:0]      all_bits = (32'h3F << 8) | (32'hF << INJECT_EVEN_BIT);
  max_cycles = 3_000_000;
  apb.idle_max = 0;
  ijtag_begin();
  prepare_session(session);
  word = cfg.gold_base;

  // rst_ni in the middle of store traffic clears every pending bit
  for (int unsigned n = 0; n < 2; n++) begin
    apb.write_ok(REG_CTRL, all_bits);
    check_pending(4'hF, "before rst_ni");
    fork
      begin
        word_t value;
        apb.store_read(word, value);
      end
      begin
        wait_cycles(2 + n);
        block_reset(2);
      end
    join
    apb.idle();
    wait (rst_n);

    // First access after the release: a store write, not injected
    apb.write_ok(lane_address(word, 0), store.words[word][31:0]);
    check_lane_image(word, 0, 2'b00, "store write in the first cycle after rst_ni");
    check_pending(4'h0, "after rst_ni");
  end
  apb.write_ok(REG_IRQ_STATUS, 32'hF);

  // The TAP reset and the 1687 reset leave them, and the first TDR access
  // after each takes the store bits
  for (int unsigned kind = 0; kind < 2; kind++) begin
    longint update_cycle;
    fresh_log();
    apb.write_ok(REG_CTRL, 32'h3 << INJECT_EVEN_BIT);
    fork
      begin
        word_t value;
        apb.store_read(word, value);
      end
      begin
        wait_cycles(1);
        if (kind == 0) begin
          tap_reset <= 1'b1;
          wait_cycles(4);
          tap_reset <= 1'b0;
        end else begin
          ijtag_reset("ijtag");
        end
      end
    join
    check_pending(4'b0011, kind == 0 ? "after the TAP reset" : "after the 1687 reset");
    tdr_write(lane_address(word, 1), store.words[word][63:32], update_cycle);
    wait_cycles(4);
    check_lane_image(word, 1, 2'b11, "TDR store write after the reset");
    check_pending(4'b0000, "after the TDR store write");
    port_store_read_error(SRC_APB, word, 1, store.words[word][63:32], 1);
    check_error_log("after the read of the injected word");
    store_put(word);
  end

  // The session after them passes
  fresh_log();
  prepare_session(session);
  run_prepared(SRC_APB);
endtask

// ============================================================================
// I4: upsets of the timing fields around a capture window
// ============================================================================

// One session with a timing field flipped at an offset from the fall of se
// of load 0, negative offsets counted back from its last tick
task automatic timing_upset(amb_session_cfg session, int unsigned field, int offset);
  longint request_cycle;
  longint flip_cycle;
  int unsigned position = rng.below(8);
  fresh_log();
  checkers.cfg = cfg;
  start_parity_session(SRC_APB, request_cycle);
  if (offset < 0) begin
    wait_load(0, int'(session.length) + offset);
  end else begin
    while (sm_busy && !(scan_en === 1'b0 && sb_load == 0 && sb_index == int'(session.length) - 1)) @(negedge clk);
    wait_cycles(offset);
  end
  if (!sm_busy) begin
    tb_error("session ended before the upset");
    return;
  end
  flip_cycle = cycle;
  flip_timing(field, position);
  parity_end.expect_end(flip_cycle);
  expect_parity_session(SRC_APB, ERR_CONFIG_PARITY, timing_register(field));
  if (probes.available) coverage.sample_timing_upset(field);
endtask

task automatic test_upset_timing();
  amb_session_cfg session = parity_cfg(1, 2);
  int             last;
  max_cycles = 6_000_000;
  session.double_pulse = 1;
  session.stagger      = GROUPS > 1;
  session.settle       = 3;
  session.dead         = 2;
  session.gap          = 2;
  place_or_fail(session);
  prepare_session(session);
  last = int'(session.window()) + 2;
  for (int unsigned field = 0; field < TIMING_FIELDS; field++) begin
    for (int offset = -2; offset <= last; offset++) timing_upset(session, field, offset);
  end

  // Launch-on-shift window where the build has the pipeline
  if (SE_PIPE >= 1) begin
    session.settle = 1;
    session.set_capture_mode(LAUNCH_ON_SHIFT);
    prepare_session(session);
    last = int'(session.window()) + 2;
    for (int unsigned field = 0; field < TIMING_FIELDS; field += 2) begin
      for (int offset = -2; offset <= last; offset++) timing_upset(session, field, offset);
    end
  end
endtask

// ============================================================================
// Non-timing shadowed registers
// ============================================================================

// MODE is compared with no register stage and SHAPE through the pipeline
localparam bit [15:0] STEP3_TARGETS[2] = '{REG_MODE, REG_SHAPE};

// Session whose power grant never comes. The expiry of the timeout is not
// given to the cycle, so a first session measures the posting cycle, two
// cycles before sm_done_o rises. Later ones flip a shadow parity bit so that
// the error acts delta cycles from it, and only an error acting before it
// ends the session.
task automatic power_timeout_upset(bit [15:0] target, int delta, inout longint post_offset);
  amb_session_cfg session = parity_cfg(1, 2);
  int unsigned    index   = reg_index(target);
  int unsigned    latency = target == REG_MODE ? 0 : 2;
  longint         request_cycle;
  longint         acting;
  bit             posted;
  bit             measure = post_offset < 0;
  session.pwr_timeout = 4;
  prepare_session(session);
  fresh_log();
  pmu.hold_off = 1;
  start_parity_session(SRC_APB, request_cycle);
  if (!measure) begin
    acting = request_cycle + post_offset + delta;
    while (cycle < acting - latency) @(negedge clk);
    probes.flip_shadow(index, 32);
    if (delta < 0) parity_end.expect_end(acting);
  end
  wait_result(2000, posted);
  if (measure) begin
    post_offset = done_cycle - 2 - request_cycle;
    tb_note($sformatf("power timeout posted %0d cycles after the start", post_offset));
  end else if (delta >= 0 && done_cycle - 2 != request_cycle + post_offset) begin
    tb_error($sformatf("power timeout with register %02h upset: posted in cycle %0d, expected %0d", index,
                       done_cycle - 2, request_cycle + post_offset));
  end
  if (measure || delta >= 0) begin
    expect_parity_session(SRC_APB, ERR_PWR_TIMEOUT, 0);
  end else begin
    expect_parity_session(SRC_APB, ERR_CONFIG_PARITY, index);
  end
  pmu.hold_off = 0;
  wait_handshakes_done();
endtask

task automatic test_upset_shadow_regs();
  amb_session_cfg session = parity_cfg(1, 3);
  int unsigned    indices[$];
  max_cycles = 6_000_000;
  prepare_session(session);
  programming_indices(indices);
  foreach (indices[i]) begin
    int unsigned index  = indices[i];
    bit          timing = index == reg_index(REG_MODE) || index == reg_index(REG_CAPTURE) ||
                          index == reg_index(REG_DUMP_BASE);
    bit          parity = rng.chance(50);
    int unsigned position = parity ? 32 : rng.below(3);
    longint      request_cycle;
    fresh_log();
    start_parity_session(SRC_APB, request_cycle);
    wait_load(1, rng.below(session.length));
    if (!sm_busy) begin
      tb_error($sformatf("session over before the upset of register %02h", index));
      continue;
    end

    // A data upset of a register checked through the pipeline may act on
    // the units in its first two cycles, so the checks that follow the
    // units stand down for the rest of the session
    if (!parity && !timing) begin
      sb_active = 0;
      invariant_check.excused = 1;
      store_reads.enable = 0;
      checkers.window_checks = 0;
    end
    probes.flip_shadow(index, position);
    parity_end.expect_end(timing ? cycle : cycle + 2);
    expect_parity_session(SRC_APB, ERR_CONFIG_PARITY, index);
    invariant_check.excused = 0;
    store_reads.enable = 1;
  end

  // Power timeout at step 3, the upset acting one cycle before its posting
  // cycle, in it and one cycle after
  fixed_latencies();
  foreach (STEP3_TARGETS[i]) begin
    longint post_offset = -1;
    power_timeout_upset(STEP3_TARGETS[i], 0, post_offset);
    for (int delta = -1; delta <= 1; delta++) power_timeout_upset(STEP3_TARGETS[i], delta, post_offset);
  end
endtask

// ============================================================================
// Store upsets in every region a session or run reads
// ============================================================================

// Session with one store word upset before it is read
task automatic region_upset(amb_session_cfg session, int unsigned reader, int unsigned word,
                            int unsigned lane, int compared, int load = -1);
  longint  request_cycle;
  source_e source = pick_source();
  fresh_log();
  if (load < 0) flip_store(word, lane, upset_position());
  start_parity_session(source, request_cycle);
  if (load >= 0) begin
    wait_load(load, 0);
    flip_store(word, lane, upset_position());
  end
  expect_parity_session(source, ERR_STORE_PARITY, reader_detail(reader, word, lane), compared);
  store_put(word);
  if (probes.available) check_lane_image(word, lane, 2'b00, "upset word rewritten");
endtask

// Lane of a word that the build uses (a high lane only past 32 bits)
function automatic int unsigned used_lane(int unsigned bits_in_word);
  return bits_in_word > 32 ? rng.below(2) : 0;
endfunction

task automatic test_upset_store_regions();
  amb_session_cfg session;
  int unsigned    word;
  max_cycles = 8_000_000;

  // Seeds: the first at the seed load, a later one at its reseed
  session = parity_cfg(2, 2);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 1);
  prepare_session(session);
  region_upset(session, READER_SEED, cfg.seed_base, used_lane(PRPG_W), 0);
  if (cfg.seed_count > 1) begin
    word = cfg.seed_base + SW * (cfg.seed_count - 1);
    region_upset(session, READER_SEED, word, used_lane(PRPG_W), -1, 0);
  end

  // Static mask and per-pattern mask list, an entry past the first load
  session = parity_cfg(2, 2);
  session.pattern_mask_enable = 1;
  session.pmask_pattern.push_back(0);
  session.pmask_value.push_back(chain_vec_t'(1));
  session.pmask_pattern.push_back(2);
  session.pmask_value.push_back(chain_vec_t'(2));
  place_or_fail(session);
  prepare_session(session);
  region_upset(session, READER_SMASK, cfg.smask_base, used_lane(CHAINS), 0);
  region_upset(session, READER_PMASK, cfg.pmask_base + (CW + 1) + 1, used_lane(CHAINS), -1);
  region_upset(session, READER_PMASK, cfg.pmask_base + (CW + 1), 0, -1);

  // Goldens: the second interval's is never compared, in stuck-at, LOC
  // double pulse and launch-on-shift
  for (int unsigned mode = 0; mode < CAPTURE_MODES; mode++) begin
    if (mode == LAUNCH_ON_SHIFT && SE_PIPE < 1) continue;
    session = parity_cfg(2, 2);
    session.set_capture_mode(capture_mode_e'(mode));
    place_or_fail(session);
    prepare_session(session);
    region_upset(session, READER_GOLD, cfg.gold_base + MW, used_lane(MISR_W), 1);
  end
  region_upset(session, READER_GOLD, cfg.gold_base, used_lane(MISR_W), 0, 0);

  // Top-up stream from the store
  session = parity_cfg(1, 2);
  session.topup             = 1;
  session.channels          = 1;
  session.stream_from_store = 1;
  session.stream_words      = 2;
  place_or_fail(session);
  prepare_session(session);
  region_upset(session, READER_STREAM, cfg.stream_base + 1, 0, -1);

  // Bisection table and the seed of a run
  session = parity_cfg(2, 1);
  prepare_session(session);
  fresh_log();
  run_prepared(SRC_APB);
  prepare_bisect(1);
  flip_store(cfg.bisect_base, 0, upset_position());
  expect_parity_run(SRC_APB, ERR_STORE_PARITY, reader_detail(READER_TABLE, cfg.bisect_base, 0));
  store_put(cfg.bisect_base);
  flip_store(cfg.seed_base, 0, upset_position());
  expect_parity_run(SRC_TDR, ERR_STORE_PARITY, reader_detail(READER_SEED, cfg.seed_base, 0));
  store_put(cfg.seed_base);

  // Mask list of a run
  session = parity_cfg(2, 2);
  session.pattern_mask_enable = 1;
  session.pmask_pattern.push_back(1);
  session.pmask_value.push_back(chain_vec_t'(1));
  place_or_fail(session);
  prepare_session(session);
  fresh_log();
  run_prepared(SRC_APB);
  prepare_bisect(0);
  flip_store(cfg.pmask_base + 1, 0, upset_position());
  expect_parity_run(SRC_APB, ERR_STORE_PARITY, reader_detail(READER_PMASK, cfg.pmask_base + 1, 0));
  store_put(cfg.pmask_base + 1);
endtask

// ============================================================================
// Regions placed among words of bad parity
// ============================================================================

// Every word outside the listed regions gets a parity error, so a read
// outside them ends the session as well as tripping the read monitor
task automatic spoil_unlisted(int unsigned first, int unsigned last);
  for (int unsigned w = 0; w < STORE_WORDS; w++) begin
    if (w >= first && w <= last) continue;
    flip_store(w, 0, 32);
    flip_store(w, 1, 33);
  end
endtask

task automatic test_store_reads_in_regions();
  amb_session_cfg session;
  int unsigned    reads_before = store_reads.reads_checked;
  int unsigned    violations_before = store_reads.violations;
  max_cycles = 4_000_000;

  // BIST with both mask kinds and reseeding, then a run
  session = parity_cfg(3, 2);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 2);
  session.pattern_mask_enable = 1;
  session.pmask_pattern.push_back(1);
  session.pmask_value.push_back(chain_vec_t'(4));
  place_or_fail(session);
  prepare_session(session);
  spoil_unlisted(0, cfg.pmask_base + cfg.pmask_count * (CW + 1) + 2 * MW);
  fresh_log();
  run_prepared(SRC_APB);

  // The run's own checks read the whole store through APB, so it runs on a
  // clean store and only the read monitor judges its reads
  for (int unsigned w = 0; w < STORE_WORDS; w++) store_put(w);
  prepare_bisect(1);
  begin
    bisect_outcome_t expected;
    bisect_outcome_t seen;
    expected = run_model.bisect_predict();
    run_bisect(SRC_APB, expected, seen);
  end

  // Top-up from the store, the stream read cyclically
  for (int unsigned w = 0; w < STORE_WORDS; w++) store_put(w);
  session = parity_cfg(1, 2);
  session.topup             = 1;
  session.channels          = 1;
  session.stream_from_store = 1;
  session.stream_words      = 3;
  place_or_fail(session);
  prepare_session(session);
  spoil_unlisted(0, cfg.stream_base + cfg.stream_words - 1);
  fresh_log();
  run_prepared(SRC_APB);
  check_error_log("after sessions among spoilt words");
  for (int unsigned w = 0; w < STORE_WORDS; w++) store_put(w);

  // The monitor must have seen the sequencer's reads
  if (store_reads.reads_checked == reads_before) tb_error("no sequencer-side store read was monitored");
  if (store_reads.violations != violations_before) begin
    tb_error($sformatf("%0d store reads outside the listed words", store_reads.violations - violations_before));
  end
endtask

// ============================================================================
// I5: static mask flops and buffered words
// ============================================================================

localparam int unsigned MEET_NONE     = 0;
localparam int unsigned MEET_ABORT    = 1;
localparam int unsigned MEET_GRANT    = 2;
localparam int unsigned MEET_WATCHDOG = 3;

// Session ending on an upset whose acting cycle F the test knows. An abort
// or the watchdog acting in an earlier cycle wins and the upset is ignored,
// and in the same cycle the parity error wins.
task automatic expect_meet(source_e source, int detail, longint acting, longint other_acting, int other_code,
                           int other_detail, source_e other_source);
  if (other_acting >= 0 && other_acting < acting) begin
    expect_parity_session(source, other_code, -1, -1, 0);
    log_expect(other_code, other_detail, other_source);
    check_error_log($sformatf("after an upset acting in cycle %0d behind an abort acting in cycle %0d", acting,
                              other_acting));
  end else begin
    parity_end.expect_end(acting);
    expect_parity_session(source, ERR_STORE_PARITY, detail);
  end
endtask

// Waits for a cycle in the given sequencer state in which a sequencer-side
// store read is in flight, that is requested in it or in the MEM_LATENCY
// cycles before, so that its word arrives in that cycle at the latest. Once
// the state has been entered the given number of times, its next cycle is
// taken whether a read is in flight or not. A sequencer read takes both
// lanes of its bank in one cycle, which a port read of one lane never does.
task automatic wait_state_reading(seq_state_e state, int unsigned entries, output bit in_flight);
  int unsigned              entered   = 0;
  bit                       in_state  = 0;
  bit [amb_pkg::MEM_LATENCY:0] requests = '0;
  while (sm_busy) begin
    requests = {requests[amb_pkg::MEM_LATENCY-1:0],
                amb_tb_top.sram_read[0] == 2'b11 || amb_tb_top.sram_read[1] == 2'b11};
    if (probes.seq_state() == state) begin
      if (!in_state) entered++;
      in_state = 1;
      if (|requests || entered >= entries) break;
    end else begin
      in_state = 0;
    end
    @(negedge clk);
  end
  in_flight = |requests;
  if (sm_busy) begin
    tb_note($sformatf("static mask upset in state %s in cycle %0d, store read in flight %0b", state.name(), cycle,
                      in_flight));
  end
endtask

// Waits from the last tick of a load to the first of the two boundary
// cycles that follow its capture window. A sequencer store read requested
// in it or in the cycle before must still be in flight.
task automatic wait_boundary_reading(amb_session_cfg session, output bit in_flight);
  bit         requested   = 0;
  bit         requested_q = 0;
  seq_state_e state;
  repeat (session.window() + 1) begin
    @(negedge clk);
    requested_q = requested;
    requested   = amb_tb_top.sram_read[0] == 2'b11 || amb_tb_top.sram_read[1] == 2'b11;
  end
  in_flight = requested || requested_q;
  state     = probes.seq_state();
  if (sm_busy) begin
    tb_note($sformatf("static mask upset at the boundary in cycle %0d, state %s, store read in flight %0b", cycle,
                      state.name(), in_flight));
  end
endtask

// Pause upsets that met a sequencer store read in flight, of
// PAUSE_READ_LEADS withdrawals one tick apart
localparam int unsigned PAUSE_READ_LEADS = 4;
int unsigned pause_reads_met;

// Static mask flop flipped at a chosen point, F the next cycle
task automatic smask_upset(amb_session_cfg session, string where, int unsigned meet = MEET_NONE,
                           int offset = 0);
  longint      request_cycle;
  longint      abort_cycle = -1;
  longint      flip_cycle;
  int unsigned lanes     = (CHAINS + 31) / 32;
  int unsigned mask_lane = rng.below(lanes);
  int unsigned position  = rng.chance(20) ? 32 + rng.below(2) : rng.below(CHAINS - 32 * mask_lane < 32 ?
                                                                            CHAINS - 32 * mask_lane : 32);
  source_e     source    = pick_source();
  int          detail    = reader_detail(READER_SMASK, cfg.smask_base + mask_lane / 2, mask_lane % 2);
  bit          in_flight = 0;
  fresh_log();
  start_parity_session(source, request_cycle);
  case (where)
    "first pulse": while (sm_busy && !(|capture_en)) @(negedge clk);
    "second pulse": begin
      while (sm_busy && !(|capture_en)) @(negedge clk);
      @(negedge clk);
      while (sm_busy && !(|capture_en)) @(negedge clk);
    end
    "settle": begin
      wait_load(1, 0);
      while (sm_busy && scan_en) @(negedge clk);
    end
    "grant pause": begin
      wait_load(0, int'(session.length) - 2);
      fork
        pmu.withdraw(session.window() + 60);
      join_none
      while (sm_busy && pwr_grant) @(negedge clk);
      wait_cycles(session.window() + 12);
    end
    "boundary cycles": begin
      wait_load(1, int'(session.length) - 1);
      wait_boundary_reading(session, in_flight);
    end
    "pause read": begin
      wait_load(1, int'(session.length) - 2 - offset);
      fork
        pmu.withdraw(session.window() + 80);
      join_none
      while (sm_busy && pwr_grant) @(negedge clk);
      wait_state_reading(SEQ_PAUSE, 1, in_flight);
    end
    "watchdog": ;
    default: wait_load(int'(session.patterns()) / 2, rng.below(session.length));
  endcase
  if (!sm_busy) begin
    tb_error($sformatf("session over before the static mask upset (%s)", where));
    wait (!pmu.withdrawn);
    return;
  end
  if (where == "boundary cycles" && !in_flight) begin
    tb_error($sformatf("static mask upset (%s) in cycle %0d met no sequencer store read in flight", where, cycle));
  end
  if (where == "pause read" && in_flight) pause_reads_met++;

  // An sm_abort_i rise in cycle r acts in r + 1
  if (meet == MEET_ABORT) begin
    fork
      sm_pulse_abort(abort_cycle);
      begin
        wait_cycles(offset);
        flip_cycle = cycle;
        probes.flip_smask(mask_lane, position);
      end
    join
    expect_meet(source, detail, flip_cycle + 1, abort_cycle + 1, ERR_ABORT, SRC_SM, source);
  end else if (meet == MEET_WATCHDOG) begin
    longint watchdog_acts = watchdog_cycle(request_cycle + 1, session.watchdog);
    while (sm_busy && cycle < watchdog_acts - 1 + offset) @(negedge clk);
    if (!sm_busy) begin
      tb_error("session over before the watchdog");
      return;
    end
    flip_cycle = cycle;
    probes.flip_smask(mask_lane, position);
    expect_meet(source, detail, flip_cycle + 1, watchdog_acts, ERR_WATCHDOG, -1, source);
  end else begin
    flip_cycle = cycle;
    probes.flip_smask(mask_lane, position);
    parity_end.expect_end(flip_cycle + 1);
    expect_parity_session(source, ERR_STORE_PARITY, detail);
  end
  wait (!pmu.withdrawn);
  if (probes.available) coverage.sample_smask_point(where, meet);
endtask

// Static mask parity bit flipped at each offset from the fall of a grant that
// stays withdrawn past the power timeout. The parity error wins up to the
// cycle in which the timeout acts, that cycle included, so the outcomes
// switch from parity to ERR_GRANT_TIMEOUT once. The specification gives the
// timeout in units of 16 cycles but not the cycle in which it expires, so
// only the switch and its lower bound are checked.
task automatic grant_timeout_sweep(amb_session_cfg session, int unsigned span);
  int first_timeout = -1;
  int last_parity   = -1;
  for (int offset = 0; offset < int'(span); offset++) begin
    longint      request_cycle;
    bit          posted;
    bit [31:0]   entry;
    int unsigned mask_lane = rng.below((CHAINS + 31) / 32);
    int          detail    = reader_detail(READER_SMASK, cfg.smask_base + mask_lane / 2, mask_lane % 2);
    fresh_log();
    start_parity_session(SRC_APB, request_cycle);
    wait_load(0, int'(session.length) - 2);
    fork
      pmu.withdraw(16 * session.pwr_timeout + span + 200);
    join_none
    while (sm_busy && pwr_grant) @(negedge clk);
    wait_cycles(offset);

    // Past the timeout the session may be over before the upset
    if (!sm_busy) begin
      if (first_timeout < 0) tb_error($sformatf("session over %0d cycles after the grant fell", offset));
      wait (!pmu.withdrawn);
      break;
    end
    probes.flip_smask(mask_lane, 32 + rng.below(2));
    wait_result(session_limit(cfg), posted);
    apb.read_ok(REG_ERR_LOG0, entry);
    if (entry[7:0] == ERR_STORE_PARITY) begin
      if (first_timeout >= 0) begin
        tb_error($sformatf("upset %0d cycles after the grant fell ended on parity after the timeout won at %0d",
                           offset, first_timeout));
      end
      last_parity = offset;
      expect_parity_session(SRC_APB, ERR_STORE_PARITY, detail, 0);
    end else begin
      if (first_timeout < 0) first_timeout = offset;
      expect_parity_session(SRC_APB, ERR_GRANT_TIMEOUT, grant_load(), 0);
    end
    wait (!pmu.withdrawn);
    if (first_timeout >= 0 && offset >= first_timeout + 2) break;
  end
  tb_note($sformatf("grant timeout sweep: parity up to offset %0d, timeout from %0d", last_parity, first_timeout));
  if (last_parity < 0 || first_timeout < 0) begin
    tb_error($sformatf("grant timeout sweep over %0d cycles: both endings expected", span));
  end else if (first_timeout < int'(16 * session.pwr_timeout)) begin
    tb_error($sformatf("grant timeout acted %0d cycles after the grant fell, below its %0d cycles", first_timeout,
                       16 * session.pwr_timeout));
  end
endtask

// ----------------------------------------------------------------------------
// Heaviest store traffic
// ----------------------------------------------------------------------------

// Every load reads a mask entry and a golden and makes a dump write, a BIST
// load a seed as well and a top-up load its stream words with the most
// active channels. Loads are single passes of the shortest length at d = 1
// with the shortest window of the build, launch-on-shift with SETTLE 1 and
// DEAD 0 (stuck-at where SE_PIPE is 0).
function automatic amb_session_cfg heaviest_cfg(bit topup);
  int unsigned    intervals = INTERVALS < 16 ? INTERVALS : 16;
  int unsigned    stream    = 0;
  amb_session_cfg session;
  if (topup) begin
    session = topup_cfg(intervals, 1, 0, CHANNEL_LIMIT, 1);
    stream  = (session.topup_words() + session.words_per_store_word() - 1) / session.words_per_store_word();
  end else begin
    session = parity_cfg(intervals, 1);
    set_seeds(session, SEEDS < 4 ? SEEDS : 4, 1);
  end
  session.hold   = 0;
  session.settle = 1;
  session.dead   = 0;
  if (SE_PIPE >= 1) session.set_capture_mode(LAUNCH_ON_SHIFT);
  session.pattern_mask_enable = 1;
  for (int unsigned p = 0; p < session.patterns(); p++) begin
    session.pmask_pattern.push_back(p);
    session.pmask_value.push_back(rng.chain_bits(25));
  end
  while (!session.place_regions() || session.stream_base + stream > STORE_WORDS) begin
    void'(session.pmask_pattern.pop_back());
    void'(session.pmask_value.pop_back());
  end
  if (topup) session.stream_words = stream;
  return session;
endfunction

// Store words that the sequencer reads for one load of heaviest_cfg
function automatic int unsigned load_demand(amb_session_cfg session);
  int unsigned ticks = session.warmup() + session.length;
  int unsigned words = CW + 1 + MW;
  if (session.topup) return words + (ticks + session.words_per_store_word() - 1) / session.words_per_store_word();
  return words + SW;
endfunction

// One session of heaviest_cfg with APB reading its regions back to back.
// The sequencer never waits in BOUNDARY, STALLS stays 0 and every boundary
// costs 2 cycles. Reads are counted per bank over a sliding pattern period
// from load 1 to load P-1, which leaves out the start-up reads of step 4.
task automatic heaviest_session(bit topup);
  amb_session_cfg session = heaviest_cfg(topup);
  int unsigned    period;
  int unsigned    last_word;
  int unsigned    boundary_cycles = 0;
  int unsigned    busiest         = 0;
  int unsigned    busiest_port    = 0;
  int unsigned    port_most       = 0;
  int unsigned    odd_overheads   = 0;
  int unsigned    idle_max        = apb.idle_max;
  longint         reads[4][$];
  longint         request_cycle;
  word_t          word;
  period    = session.scan_cycles(0) + session.warmup() * session.shift_period() + session.window() + 2;
  last_word = session.stream_base + (topup ? session.stream_words : 0) - 1;
  prepare_session(session);
  apb.idle_max = 0;
  start_session(SRC_APB, request_cycle);
  fork
    while (sm_busy) begin
      @(negedge clk);
      if (probes.seq_state() == SEQ_BOUNDARY) boundary_cycles++;
      if (sb_load < 1 || sb_load >= int'(session.patterns())) continue;

      // Index 2*bank for the sequencer, which reads both lanes, 2*bank+1 for a port lane
      for (int unsigned b = 0; b < 2; b++) begin
        if (amb_tb_top.sram_read[b] == 2'b11) reads[2*b].push_back(cycle);
        else if (amb_tb_top.sram_read[b] != 2'b00) reads[2*b+1].push_back(cycle);
        for (int unsigned i = 2 * b; i <= 2 * b + 1; i++) begin
          while (reads[i].size() > 0 && reads[i][0] <= cycle - period) void'(reads[i].pop_front());
        end
        if (reads[2*b].size() > busiest) begin
          busiest      = reads[2*b].size();
          busiest_port = reads[2*b+1].size();
        end
        if (reads[2*b+1].size() > port_most) port_most = reads[2*b+1].size();
      end
    end
    while (sm_busy) apb.store_read(rng.below(last_word + 1), word);
  join
  apb.idle_max = idle_max;
  finish_session(SRC_APB);
  check_complete_session();
  foreach (checkers.overhead[i]) if (checkers.overhead[i] != 2) odd_overheads++;

  tb_note($sformatf({"heaviest %s traffic, CHAINS %0d, L %0d, %s: %0d words a load, period %0d cycles, ",
                     "busiest bank %0d sequencer and %0d port reads in one period (ports at most %0d), ",
                     "BOUNDARY %0d cycles, STALLS %0d, overhead max %0d over %0d boundaries"},
                    topup ? "top-up" : "BIST", CHAINS, session.length, capture_mode_name(session.capture_mode()),
                    load_demand(session), period, busiest, busiest_port, port_most, boundary_cycles,
                    session_stalls, checkers.max_overhead(), checkers.overhead.size()));
  if (session.pmask_count < session.patterns()) begin
    tb_error($sformatf("the store holds mask entries for %0d of %0d patterns", session.pmask_count,
                       session.patterns()));
  end
  if (busiest < load_demand(session) / 2) begin
    tb_error($sformatf("busiest bank took %0d sequencer reads in a period, below half of %0d words a load", busiest,
                       load_demand(session)));
  end
  if (boundary_cycles != 0) tb_error($sformatf("%0d cycles in BOUNDARY under the heaviest store traffic",
                                                boundary_cycles));
  if (session_stalls != 0) tb_error($sformatf("STALLS %0d under the heaviest store traffic", session_stalls));
  if (odd_overheads != 0 || checkers.overhead.size() == 0) begin
    tb_error($sformatf("%0d of %0d boundaries not at 2 cycles", odd_overheads, checkers.overhead.size()));
  end
endtask

// Under the heaviest store traffic of the build no prefetch is late, so the
// sequencer never waits in BOUNDARY
task automatic heaviest_sessions();
  heaviest_session(0);
  heaviest_session(1);
endtask

task automatic test_upset_smask_boundary();
  max_cycles = 6_000_000;
  heaviest_sessions();
endtask

// Static mask upset in the two boundary cycles under the heaviest store
// traffic, with the words of the next load in flight
task automatic smask_heaviest_upset();
  amb_session_cfg session = heaviest_cfg(0);
  prepare_session(session);
  smask_upset(session, "boundary cycles");
endtask

// +SMASK_CASES=heaviest runs only the upset under the heaviest store
// traffic, which is how the widest builds run this test
task automatic test_upset_smask();
  amb_session_cfg session;
  string          points[4] = '{"shift", "first pulse", "second pulse", "settle"};
  string          cases     = "all";
  max_cycles = 6_000_000;
  void'($value$plusargs("SMASK_CASES=%s", cases));
  if (cases == "heaviest") begin
    smask_heaviest_upset();
    return;
  end
  if (cases != "all") tb_error($sformatf("SMASK_CASES=%s, expected heaviest or none", cases));
  session = parity_cfg(2, 3);
  session.double_pulse = 1;
  session.stagger      = 0;
  place_or_fail(session);
  prepare_session(session);
  foreach (points[i]) smask_upset(session, points[i]);
  for (int offset = 0; offset <= 2; offset++) smask_upset(session, "shift", MEET_ABORT, offset);
  smask_upset(session, "grant pause", MEET_GRANT);

  // The heaviest sessions run here too, because their random draws place the
  // upsets of the cases after them. Without them seed 207 of the mixed build
  // no longer shows its known failure.
  heaviest_sessions();
  smask_heaviest_upset();

  // Pause with sequencer store reads in flight. Every load carries a
  // reseed, a per-pattern mask and an interval end, and launch-on-shift
  // with SETTLE 1 and DEAD 0 is the shortest window, so the pause begins
  // while the words read after the last tick are still on their way.
  if (SE_PIPE < 1) tb_error("the pause read upset needs SE_PIPE >= 1 for its window");
  session = parity_cfg(4, 1);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 1);
  session.settle = 1;
  session.dead   = 0;
  session.set_capture_mode(LAUNCH_ON_SHIFT);
  session.pattern_mask_enable = 1;
  for (int unsigned p = 0; p < session.patterns(); p++) begin
    session.pmask_pattern.push_back(p);
    session.pmask_value.push_back(rng.chain_bits(25));
  end
  place_or_fail(session);
  prepare_session(session);

  // The withdrawal moves back a tick at a time, so that the pause begins
  // with the reads of the next load at a different stage. At least one of
  // the upsets must meet a read in flight.
  pause_reads_met = 0;
  for (int lead = 0; lead < PAUSE_READ_LEADS; lead++) smask_upset(session, "pause read", MEET_GRANT, lead);
  if (pause_reads_met == 0) begin
    tb_error($sformatf("none of %0d pause upsets met a sequencer store read in flight", PAUSE_READ_LEADS));
  end

  // Grant timeout around the upset
  session = parity_cfg(2, 3);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 1);
  place_or_fail(session);
  session.pwr_timeout = 1;
  prepare_session(session);
  grant_timeout_sweep(session, 64);

  // Watchdog one cycle either side of the upset acting
  session = parity_cfg(8, 8);
  session.watchdog = 1;
  place_or_fail(session);
  prepare_session(session);
  for (int offset = -1; offset <= 1; offset++) smask_upset(session, "watchdog", MEET_WATCHDOG, offset);

  if (SE_PIPE >= 1) begin
    session = parity_cfg(2, 3);
    session.double_pulse = 1;
    session.settle       = 1;
    session.set_capture_mode(LAUNCH_ON_SHIFT);
    place_or_fail(session);
    prepare_session(session);
    foreach (points[i]) smask_upset(session, points[i]);
  end

  // Top-up sessions from the pins and from the store
  for (int unsigned from_store = 0; from_store < 2; from_store++) begin
    session = parity_cfg(1, 3);
    session.topup             = 1;
    session.channels          = 1;
    session.stream_from_store = from_store;
    if (from_store) session.stream_words = 6;
    place_or_fail(session);
    prepare_session(session);
    smask_upset(session, "shift");
  end
endtask

// ----------------------------------------------------------------------------
// Buffered words
// ----------------------------------------------------------------------------

// Store word and lane of a bit of a buffered value that holds consecutive
// words from base
function automatic int buffer_detail(int unsigned reader, int unsigned base, int unsigned position);
  return reader_detail(reader, base + position / 64, (position % 64) / 32);
endfunction

// One log entry of ERR_STORE_PARITY whose word lies in a region, for
// buffers whose word the test cannot name in advance
task automatic expect_region_entry(source_e source, int unsigned reader, int unsigned first, int unsigned last);
  bit [31:0] entry;
  apb.read_ok(REG_ERR_LOG0, entry);
  if (entry[7:0] != ERR_STORE_PARITY || entry[10:8] != source || entry[31:29] != reader + 1 ||
      entry[27:16] < first || entry[27:16] > last) begin
    tb_error($sformatf("ERR_LOG0 %08h, expected ERR_STORE_PARITY of reader %0d on a word from %0d to %0d",
                       entry, reader + 1, first, last));
  end
endtask

// Golden register flipped at each cycle from the last tick of interval 0.
// Up to its compare the golden fails and interval 0 is not compared, after
// it the flip is never checked and the session passes. A fail is never
// posted, and the boundary is crossed once.
task automatic golden_sweep(amb_session_cfg session, int unsigned span);
  int unsigned parity_endings = 0;
  int unsigned passes = 0;
  for (int unsigned offset = 0; offset < span; offset++) begin
    longint  request_cycle;
    bit      posted;
    bit [31:0] status;
    int unsigned position = rng.below(MISR_W);
    fresh_log();
    start_parity_session(SRC_APB, request_cycle);
    while (sm_busy && !interval_end_cycle.exists(0)) @(negedge clk);
    wait_cycles(offset);
    if (!sm_busy) begin
      tb_error($sformatf("session over %0d cycles after the end of interval 0", offset));
      continue;
    end
    probes.flip_buffer(BUFFER_GOLD, position, 0);
    if (probes.available) coverage.sample_buffer_upset(BUFFER_GOLD);
    wait_result(session_limit(cfg), posted);
    apb.read_ok(REG_STATUS, status);
    if (status[3:2] == 2'(RESULT_FAIL) || sm_fail) begin
      tb_error($sformatf("golden register upset %0d cycles after the last tick of interval 0: fail posted",
                         offset));
    end else if (status[3:2] == 2'(RESULT_PASS)) begin
      passes++;
      check_result(expected_result(0), SRC_APB);
    end else begin
      if (passes > 0) tb_error($sformatf("golden upset %0d cycles after the interval end ended the session after a later one passed",
                                         offset));
      parity_endings++;
      expect_parity_session(SRC_APB, ERR_STORE_PARITY, buffer_detail(READER_GOLD, cfg.gold_base, position), 0);
    end
  end
  if (parity_endings == 0 || passes == 0) begin
    tb_error($sformatf("golden sweep over %0d cycles: %0d parity endings, %0d passes, both expected", span,
                       parity_endings, passes));
  end
endtask

task automatic test_upset_buffers();
  amb_session_cfg session;
  longint         request_cycle;
  longint         flip_cycle;
  int unsigned    position;
  max_cycles = 8_000_000;

  // Seed buffer between its fetch in load 1 and its use by load 2
  session = parity_cfg(2, 2);
  set_seeds(session, SEEDS < 3 ? SEEDS : 3, 2);
  place_or_fail(session);
  prepare_session(session);
  fresh_log();
  position = rng.below(PRPG_W);
  start_parity_session(SRC_APB, request_cycle);
  wait_load(1, int'(session.length) - 2);
  probes.flip_buffer(BUFFER_SEED, position, 0);
  if (probes.available) coverage.sample_buffer_upset(BUFFER_SEED);
  expect_parity_session(SRC_APB, ERR_STORE_PARITY,
                        buffer_detail(READER_SEED, cfg.seed_base + (1 % cfg.seed_count) * SW, position), 0);

  // Held header of entry 1 while load 1 runs, F the next cycle
  session = parity_cfg(2, 2);
  session.pattern_mask_enable = 1;
  session.pmask_pattern.push_back(0);
  session.pmask_value.push_back(chain_vec_t'(1));
  session.pmask_pattern.push_back(2);
  session.pmask_value.push_back(chain_vec_t'(2));
  place_or_fail(session);
  prepare_session(session);
  for (int unsigned meet = MEET_NONE; meet <= MEET_ABORT; meet++) begin
    longint abort_cycle = -1;
    fresh_log();
    position = rng.below(24);
    start_parity_session(SRC_SM, request_cycle);
    wait_load(1, rng.below(session.length));
    if (meet == MEET_ABORT) begin
      fork
        sm_pulse_abort(abort_cycle);
        begin
          flip_cycle = cycle;
          probes.flip_buffer(BUFFER_HEADER, position, 0);
        end
      join
    end else begin
      flip_cycle = cycle;
      probes.flip_buffer(BUFFER_HEADER, position, 0);
    end
    expect_meet(SRC_SM, reader_detail(READER_PMASK, cfg.pmask_base + CW + 1, 0), flip_cycle + 1,
                meet == MEET_ABORT ? abort_cycle + 1 : -1, ERR_ABORT, SRC_SM, SRC_SM);
  end

  // Mask in use for the unload of pattern 0, inside load 1, F the next cycle
  fresh_log();
  position = rng.below(CHAINS);
  start_parity_session(SRC_APB, request_cycle);
  wait_load(1, 1 + rng.below(session.length - 2));
  flip_cycle = cycle;
  probes.flip_buffer(BUFFER_MASK_IN_USE, position, 0);
  if (probes.available) coverage.sample_buffer_upset(BUFFER_MASK_IN_USE);
  parity_end.expect_end(flip_cycle + 1);
  tb_note($sformatf("mask in use upset at bit %0d, mask list from word %0d", position, cfg.pmask_base));
  expect_parity_session(SRC_APB, ERR_STORE_PARITY, buffer_detail(READER_PMASK, cfg.pmask_base + 1, position), 0);

  // Mask stage of entry 1, fetched during load 2 and checked at its install
  fresh_log();
  position = rng.below(CHAINS);
  start_parity_session(SRC_APB, request_cycle);
  wait_load(2, int'(session.length) - 1);
  probes.flip_buffer(BUFFER_MASK_STAGE, position, 0);
  if (probes.available) coverage.sample_buffer_upset(BUFFER_MASK_STAGE);
  expect_parity_session(SRC_APB, ERR_STORE_PARITY,
                        buffer_detail(READER_PMASK, cfg.pmask_base + CW + 2, position), 0);

  // Golden register around its compare
  session = parity_cfg(2, 2);
  prepare_session(session);
  golden_sweep(session, 24);

  // Golden register while the grant is withdrawn at the end of interval 0
  fresh_log();
  position = rng.below(MISR_W);
  start_parity_session(SRC_APB, request_cycle);
  wait_load(1, int'(session.length) - 2);
  fork
    pmu.withdraw(400);
  join_none
  while (sm_busy && pwr_grant) @(negedge clk);
  wait_cycles(4);
  probes.flip_buffer(BUFFER_GOLD, position, 0);
  expect_parity_session(SRC_APB, ERR_STORE_PARITY, buffer_detail(READER_GOLD, cfg.gold_base, position), 0);
  wait (!pmu.withdrawn);

  // Header upset one cycle either side of the watchdog acting
  session = parity_cfg(8, 8);
  session.pattern_mask_enable = 1;
  session.pmask_pattern.push_back(63);
  session.pmask_value.push_back(chain_vec_t'(1));
  session.watchdog = 1;
  place_or_fail(session);
  prepare_session(session);
  for (int offset = -1; offset <= 1; offset++) begin
    longint watchdog_acts;
    fresh_log();
    start_parity_session(SRC_APB, request_cycle);
    watchdog_acts = watchdog_cycle(request_cycle + 1, 1);
    while (sm_busy && cycle < watchdog_acts - 1 + offset) @(negedge clk);
    if (!sm_busy) begin
      tb_error("session over before the watchdog");
      continue;
    end
    flip_cycle = cycle;
    probes.flip_buffer(BUFFER_HEADER, 0, 0);
    if (probes.available) coverage.sample_buffer_upset(BUFFER_HEADER);
    expect_meet(SRC_APB, reader_detail(READER_PMASK, cfg.pmask_base, 0), flip_cycle + 1, watchdog_acts,
                ERR_WATCHDOG, -1, SRC_APB);
  end

  // Stream word and channel word of a top-up session from the store
  session = parity_cfg(1, 3);
  session.topup             = 1;
  session.channels          = 1;
  session.stream_from_store = 1;
  session.stream_words      = 6;
  place_or_fail(session);
  prepare_session(session);
  for (int unsigned buffer = BUFFER_STREAM; buffer <= BUFFER_CHANNEL_WORD; buffer++) begin
    fresh_log();
    start_parity_session(SRC_APB, request_cycle);
    wait_load(1, rng.below(session.length));
    probes.flip_buffer(buffer_e'(buffer), rng.below(64), 0);
    if (probes.available) coverage.sample_buffer_upset(buffer_e'(buffer));
    expect_parity_session(SRC_APB, ERR_STORE_PARITY, -1, 1, 0);
    expect_region_entry(SRC_APB, READER_STREAM, cfg.stream_base, cfg.stream_base + cfg.stream_words - 1);
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_parity_test(string name);
  case (name)
    "inject_keyon":           test_inject_keyon();
    "inject_shadow":          test_inject_shadow();
    "inject_store_lanes":     test_inject_store_lanes();
    "inject_reg":             test_inject_reg();
    "inject_reset":           test_inject_reset();
    "upset_timing":           test_upset_timing();
    "upset_shadow_regs":      test_upset_shadow_regs();
    "upset_store_regions":    test_upset_store_regions();
    "store_reads_in_regions": test_store_reads_in_regions();
    "upset_smask":            test_upset_smask();
    "upset_smask_boundary":   test_upset_smask_boundary();
    "upset_buffers":          test_upset_buffers();
    default:                  tb_error($sformatf("unknown test %s", name));
  endcase
endtask
