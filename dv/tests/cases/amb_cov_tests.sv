// ============================================================================
// amb_cov_tests.sv : top-level tests of requests that meet
// ============================================================================

// ============================================================================
// Store traffic from APB during a session
// ============================================================================

// APB reads the seed, mask and golden regions while the sequencer fetches
// from them on every pattern. The session must still match the model, and
// every word read must hold what was written before the start.
task automatic test_store_contention();
  amb_session_cfg session = base_cfg(INTERVALS < 4 ? INTERVALS : 4, 6);
  longint         request_cycle;
  bit             posted;
  bit             reading = 1;
  int unsigned    reads = 0;
  int unsigned    words[$];
  set_k(session, 2);
  session.hold   = CHAINS / 4;
  session.stride = 1;
  set_seeds(session, SEEDS < 4 ? SEEDS : 4, 1);
  session.pattern_mask_enable = 1;
  for (int unsigned p = 0; p < session.patterns(); p++) begin
    session.pmask_pattern.push_back(p);
    session.pmask_value.push_back(rng.chain_bits(25));
  end
  place_or_fail(session);
  max_cycles = 2_000_000;
  prepare_session(session);

  // Words that the session reads and never writes
  for (int unsigned w = 0; w < session.seed_count * SW; w++) words.push_back(session.seed_base + w);
  for (int unsigned w = 0; w < session.pmask_count * (CW + 1); w++) words.push_back(session.pmask_base + w);
  for (int unsigned w = 0; w < session.intervals * MW; w++) words.push_back(session.gold_base + w);
  for (int unsigned w = 0; w < CW; w++) words.push_back(session.smask_base + w);

  apb.idle_max = 0;
  start_session(SRC_APB, request_cycle);
  fork
    begin
      wait_result(session_limit(cfg), posted);
      reading = 0;
    end
    while (reading) begin
      int unsigned word = words[rng.below(words.size())];
      word_t       value;
      apb.store_read(word, value);
      reads++;
      if (value != store.words[word]) begin
        tb_error($sformatf("store word %0d read %016h during the session, written %016h", word,
                           value, store.words[word]));
      end
    end
  join
  tb_note($sformatf("%0d store reads during the session", reads));
  if (!posted) return;
  check_result(expected_result(0), SRC_APB);
  check_complete_session();
endtask

// ============================================================================
// APB and TDR in one cycle
// ============================================================================

// The APB write is moved across the TDR update one cycle at a time, so that
// one step meets it in the same cycle. Both writes must take effect.
task automatic test_apb_tdr_same_cycle();
  bit [31:0] value;
  word_t     word;
  longint    update_cycle;
  int        span = 2 * int'(tck_half) + 12;
  max_cycles = 2_000_000;
  apb.idle_max = 0;
  for (int offset = 0; offset < span; offset++) begin
    bit [31:0] tdr_value = 32'(16 + offset);
    bit [31:0] apb_value = 32'(2 * offset + 1);
    fork
      tdr_write(REG_LENGTH, tdr_value, update_cycle);
      begin
        wait (update_dr);
        wait_cycles(offset);
        apb.write_ok(REG_SEED_BASE, apb_value);
      end
    join
    wait_cycles(8);
    apb.read_ok(REG_LENGTH, value);
    if (value != tdr_value) tb_error($sformatf("offset %0d: LENGTH %0d, TDR wrote %0d", offset, value, tdr_value));
    apb.read_ok(REG_SEED_BASE, value);
    if (value != apb_value) tb_error($sformatf("offset %0d: SEED_BASE %0d, APB wrote %0d", offset, value, apb_value));
  end

  // Same for the store port: the TDR writes the low half of one word, APB
  // the low half of the next
  for (int offset = 0; offset < span + 16; offset++) begin
    int unsigned tdr_word = 2 * offset;
    bit [31:0]   tdr_value = 32'hA500_0000 | 32'(offset);
    bit [31:0]   apb_value = 32'h5A00_0000 | 32'(offset);
    fork
      tdr_write(16'(STORE_WINDOW + 8 * tdr_word), tdr_value, update_cycle);
      begin
        wait (update_dr);
        wait_cycles(offset);
        apb.write_ok(16'(STORE_WINDOW + 8 * (tdr_word + 1)), apb_value);
      end
    join
    wait_cycles(24);
    apb.store_read(tdr_word, word);
    if (word[31:0] != tdr_value) tb_error($sformatf("offset %0d: store word %0d low half %08h, TDR wrote %08h", offset, tdr_word, word[31:0], tdr_value));
    apb.store_read(tdr_word + 1, word);
    if (word[31:0] != apb_value) tb_error($sformatf("offset %0d: store word %0d low half %08h, APB wrote %08h", offset, tdr_word + 1, word[31:0], apb_value));
  end
  run_session(base_cfg(1, 2));
endtask

// ============================================================================
// Refused start against a session error
// ============================================================================

// An APB abort logs ERR_ABORT while sm_start_i rises a few cycles around it.
// The start is refused and logged as well, whichever cycle it lands in.
task automatic test_refusal_meets_error();
  max_cycles = 4_000_000;
  for (int offset = -2; offset <= 6; offset++) begin
    amb_session_cfg session = base_cfg(INTERVALS < 2 ? INTERVALS : 2, 3);
    longint         request_cycle;
    longint         idle_cycle;
    int unsigned    pulses;
    clear_results();
    prepare_session(session);
    start_session(SRC_APB, request_cycle);
    wait_load(1, 2);
    pulses = refused_pulses;
    fork
      abort_session(SRC_APB, request_cycle);
      begin
        do begin
          @(negedge clk);
          #1;
        end while (!(apb_bus.psel && !apb_bus.penable));
        wait_cycles(2 + offset);
        sm_start <= 1'b1;
        wait_cycles(3);
        sm_start <= 1'b0;
      end
    join
    wait_idle(2000, idle_cycle);
    wait_cycles(4);
    check_early_result(SRC_APB);
    expect_logged(ERR_ABORT, -1, SRC_APB);
    expect_logged(ERR_START_REFUSED, 0, SRC_SM);
    if (refused_pulses != pulses + 1) begin
      tb_error($sformatf("offset %0d: %0d sm_refused_o pulses, expected one", offset,
                         refused_pulses - pulses));
    end
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_cov_test(string name);
  case (name)
    "store_contention":      test_store_contention();
    "apb_tdr_same_cycle":    test_apb_tdr_same_cycle();
    "refusal_meets_error":   test_refusal_meets_error();
    default:                 tb_error($sformatf("unknown test %s", name));
  endcase
endtask
