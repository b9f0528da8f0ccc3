// ============================================================================
// amb_diag_tests.sv : diagnosis tests on the gate-level CUT
// ============================================================================

// ============================================================================
// Diagnosis table
// ============================================================================

// Faults in table order, which is also their fault site number
string diag_id[$];
string diag_net[$];
bit diag_value[$];
bit diag_detected[$];
int diag_first[$];
bit [255:0] diag_map[$];
sig_t diag_sig[int];
sig_t diag_golden[int];
word_t diag_store[int];
bit [31:0] diag_reg[int];

// Bisection lines: table base, prefix goldens by interval and m, and the
// interval and expected result of each fault's run by table position
int bisect_base = -1;
sig_t bisect_prefix[int];
int bisect_interval[int];
bisect_outcome_t bisect_expected[int];

function automatic int bisect_key(int interval, int prefix);
  return interval * 65536 + prefix;
endfunction

function automatic void diag_split(string line, ref string tokens[$]);
  string token = "";
  tokens.delete();
  for (int i = 0; i < line.len(); i++) begin
    if (line[i] inside {" ", "\t", "\n", "\r"}) begin
      if (token.len() > 0) tokens.push_back(token);
      token = "";
    end else begin
      token = {token, $sformatf("%c", line[i])};
    end
  end
  if (token.len() > 0) tokens.push_back(token);
endfunction

// Decimal, or hexadecimal after 0x; returns 0 when the token is no number
function automatic bit diag_number(string token, output bit [255:0] value);
  value = '0;
  if (token.len() > 2 && token.substr(0, 1) inside {"0x", "0X"}) begin
    return $sscanf(token.substr(2, token.len() - 1), "%h", value) == 1;
  end
  return $sscanf(token, "%d", value) == 1;
endfunction

// One programming register into the session
function automatic bit diag_register(amb_session_cfg session, bit [15:0] address, bit [31:0] value);
  diag_reg[int'(address)] = value;
  case (address)
    REG_MODE: begin
      session.topup               = value[0];
      session.plain               = value[1];
      session.divider             = value[3:2];
      session.double_pulse        = value[4];
      session.stagger             = value[5];
      session.static_mask_enable  = value[8];
      session.pattern_mask_enable = value[9];
      session.dump_enable         = value[10];
      session.stream_from_store   = value[11];
      session.sig_unload          = value[12];
      session.group_enable        = value[23:16];
      return session.mode_word() == value;
    end
    REG_LENGTH: begin
      session.length = value[12:0];
      return value[31:13] == 0;
    end
    REG_CAPTURE: begin
      session.settle = value[3:0];
      session.dead   = value[7:4];
      session.gap    = value[11:8];
      return session.capture_word() == value;
    end
    REG_SHAPE: begin
      foreach (session.k[g]) session.k[g] = value[3*g+:3];
      return session.shape_word() == value;
    end
    REG_HOLD: begin
      session.hold   = value[10:0];
      session.stride = value[26:16];
      return session.hold_word() == value;
    end
    REG_PATTERNS: begin
      session.interval_length = value[15:0];
      session.intervals       = value[24:16];
      return session.patterns_word() == value;
    end
    REG_RESEED: begin
      session.reseed_period = value[15:0];
      session.seed_count    = value[24:16];
      return session.reseed_word() == value;
    end
    REG_TOPUP:          session.channels = value[4:0];
    REG_TIMEOUT0: begin
      session.pwr_timeout     = value[15:0];
      session.quiesce_timeout = value[31:16];
    end
    REG_TIMEOUT1:       session.reset_timeout = value[15:0];
    REG_WATCHDOG:       session.watchdog = value;
    REG_SEED_BASE:      session.seed_base = value[11:0];
    REG_GOLD_BASE:      session.gold_base = value[11:0];
    REG_DUMP_BASE:      session.dump_base = value[11:0];
    REG_SMASK_BASE:     session.smask_base = value[11:0];
    REG_PMASK_BASE:     session.pmask_base = value[11:0];
    REG_PMASK_COUNT:    session.pmask_count = value[11:0];
    REG_STREAM_BASE:    session.stream_base = value[11:0];
    REG_STREAM_WORDS:   session.stream_words = value[11:0];
    REG_POLY0:          session.poly[31:0] = value;
    REG_POLY0 + 16'd4:  session.poly[63:32] = value;
    REG_POLY0 + 16'd8:  session.poly[95:64] = value;
    REG_POLY0 + 16'd12: session.poly[127:96] = value;

    // Gaps in the map read as zero
    default: begin
      diag_reg.delete(int'(address));
      return value == 0 && address >= REG_MODE && address <= REG_POLY0 + 12;
    end
  endcase
  return 1;
endfunction

// Seeds and static mask from the stated store words, nothing else allowed
function automatic bit diag_store_contents(amb_session_cfg session, string path);
  bit ok = 1;
  session.seeds.delete();
  for (int unsigned j = 0; j < session.seed_count; j++) begin
    seed_t seed = '0;
    for (int unsigned b = 0; b < PRPG_W; b++) begin
      int word = int'(session.seed_base + j * SW + b / 64);
      if (diag_store.exists(word)) seed[b] = diag_store[word][b%64];
    end
    session.seeds.push_back(seed);
  end
  session.static_mask = '0;
  for (int unsigned c = 0; c < CHAINS; c++) begin
    int word = int'(session.smask_base + c / 64);
    if (diag_store.exists(word)) session.static_mask[c] = diag_store[word][c%64];
  end
  foreach (diag_store[word]) begin
    bit seed_word = word >= int'(session.seed_base) &&
                    word < int'(session.seed_base + session.seed_count * SW);
    bit mask_word = word >= int'(session.smask_base) && word < int'(session.smask_base + CW);
    bit gold_word = word >= int'(session.gold_base) &&
                    word < int'(session.gold_base + session.intervals * MW);
    if (gold_word && diag_golden.exists((word - session.gold_base) / MW)) begin
      sig_t sig = diag_golden[(word-session.gold_base)/MW];
      if (diag_store[word] != word_t'(sig >> (64 * ((word - session.gold_base) % MW)))) begin
        tb_error($sformatf("%s: store word %0d differs from its golden line", path, word));
        ok = 0;
      end
    end else if (!seed_word && !(mask_word && session.static_mask_enable) && diag_store[word] != 0) begin
      tb_error($sformatf("%s: store word %0d is neither seed, golden nor static mask", path, word));
      ok = 0;
    end
  end
  return ok;
endfunction

// Reads the session and the faults, returns 0 after an error
function automatic bit diag_read_table(string path, amb_session_cfg session);
  int                  file;
  int                  line_number = 0;
  string               line;
  string               tokens             [$];
  bit          [255:0] number             [8];
  bit                  numbers_ok;
  int unsigned         registers_read = 0;
  bit                  ok = 1;

  session.set_defaults();
  file = $fopen(path, "r");
  if (file == 0) begin
    tb_error($sformatf("diagnosis table %s cannot be opened", path));
    return 0;
  end
  while ($fgets(
      line, file
  )) begin
    string where;
    line_number++;
    where = $sformatf("%s:%0d", path, line_number);
    diag_split(line, tokens);
    if (tokens.size() == 0 || tokens[0].substr(0, 0) == "#") continue;
    numbers_ok = 1;
    for (int i = 1; i < tokens.size() && i < 8; i++) begin
      if (tokens[0] != "netlist" && !(tokens[0] == "fault" && i == 2)) begin
        numbers_ok &= diag_number(tokens[i], number[i]) || (tokens[i] == "-1");
      end
    end
    case (tokens[0])
      "build": begin
        if (tokens.size() != 8 || !numbers_ok || number[1] != CHAINS || number[2] != GROUPS ||
            number[3] != MAX_LEN || number[4] != LANES || number[5] != CUT_FLOPS ||
            number[6] != PRPG_W || number[7] != MISR_W) begin
          tb_error($sformatf("%s: the table is for another build", where));
          ok = 0;
        end
      end
      "netlist": ;
      "reg": begin
        if (tokens.size() != 3 || !numbers_ok || !diag_register(
                session, 16'(number[1]), 32'(number[2])
            )) begin
          tb_error($sformatf("%s: register line not understood", where));
          ok = 0;
        end
        registers_read++;
      end
      "store": begin
        if (tokens.size() != 3 || !numbers_ok || number[1] >= STORE_WORDS) begin
          tb_error($sformatf("%s: store line not understood", where));
          ok = 0;
        end
        diag_store[int'(number[1])] = word_t'(number[2]);
      end
      "golden": begin
        if (tokens.size() != 3 || !numbers_ok || number[1] >= INTERVALS) begin
          tb_error($sformatf("%s: golden line not understood", where));
          ok = 0;
        end
        diag_golden[int'(number[1])] = sig_t'(number[2]);
      end
      "fault": begin
        int index = diag_id.size();
        int first;
        if (tokens.size() < 8 || !numbers_ok || number[3] > 1 || number[4] > 1 || $sscanf(
                tokens[5], "%d", first
            ) != 1) begin
          tb_error($sformatf("%s: fault line not understood", where));
          ok = 0;
          continue;
        end
        diag_id.push_back(tokens[1]);
        diag_net.push_back(tokens[2]);
        diag_value.push_back(number[3][0]);
        diag_detected.push_back(number[4][0]);
        diag_first.push_back(first);
        diag_map.push_back(number[6]);
        for (int k = 0; k + 7 < tokens.size(); k++) begin
          bit [255:0] value;
          if (!diag_number(tokens[k+7], value) || k >= INTERVALS) begin
            tb_error($sformatf("%s: signature %0d not understood", where, k));
            ok = 0;
          end
          diag_sig[index*INTERVALS+k] = sig_t'(value);
        end
        if (tokens.size() - 7 != int'(session.intervals)) begin
          tb_error(
              $sformatf(
              "%s: %0d signatures for %0d intervals", where, tokens.size() - 7, session.intervals));
          ok = 0;
        end
      end
      "table": begin
        if (tokens.size() != 2 || !numbers_ok || number[1] >= STORE_WORDS) begin
          tb_error($sformatf("%s: table line not understood", where));
          ok = 0;
        end
        bisect_base = int'(number[1]);
      end
      "prefix": begin
        if (tokens.size() != 4 || !numbers_ok || number[1] >= INTERVALS || number[2] == 0 ||
            number[2] > 65535) begin
          tb_error($sformatf("%s: prefix line not understood", where));
          ok = 0;
          continue;
        end
        bisect_prefix[bisect_key(int'(number[1]), int'(number[2]))] = sig_t'(number[3]);
      end
      "bisect": begin
        int index = diag_id.size() - 1;
        int pattern;
        if (tokens.size() != 7 || !numbers_ok || index < 0 || tokens[1] != diag_id[index] ||
            number[2] >= INTERVALS || number[3] > 5 || $sscanf(tokens[5], "%d", pattern) != 1) begin
          tb_error($sformatf("%s: bisect line not understood or not after its fault line", where));
          ok = 0;
          continue;
        end
        bisect_interval[index] = int'(number[2]);
        bisect_expected[index] = '{bisect_cause_e'(number[3]), int'(number[4]), pattern,
                                   sig_t'(number[6])};
      end
      default: begin
        tb_error($sformatf("%s: unknown keyword %s", where, tokens[0]));
        ok = 0;
      end
    endcase
  end
  $fclose(file);

  // A session the block and the testbench can run as stated
  if (registers_read == 0 || diag_id.size() == 0 || diag_golden.size() != int'(session.intervals)) begin
    tb_error($sformatf(
             "%s: %0d registers, %0d faults and %0d goldens for %0d intervals",
             path,
             registers_read,
             diag_id.size(),
             diag_golden.size(),
             session.intervals
             ));
    ok = 0;
  end
  if (session.topup || session.pattern_mask_enable || session.sig_unload || !session.dump_enable) begin
    tb_error($sformatf("%s: the session must be a BIST session with dumping and no mask list", path
             ));
    ok = 0;
  end
  ok &= diag_store_contents(session, path);
  return ok;
endfunction

function automatic string diag_table_path();
  string path = "";
  if (!$value$plusargs("DIAG_TABLE=%s", path)) tb_error("no +DIAG_TABLE given");
  return path;
endfunction

// ============================================================================
// Gate-level CUT controls
// ============================================================================

`ifdef AMB_GATE_CUT

function automatic void diag_fault_off();
  bench.cut.u_logic.fault_enable = 1'b0;
  bench.cut.u_logic.use_gates    = 1'b1;
endfunction

function automatic void diag_fault_on(int unsigned site, bit value);
  bench.cut.u_logic.fault_site   = site;
  bench.cut.u_logic.fault_value  = value;
  bench.cut.u_logic.fault_enable = 1'b1;
  bench.cut.u_logic.use_gates    = 1'b1;
endfunction

// Every next state the CUT passes through, netlist against behaviour
bit compare_stop;
int unsigned compare_states;
int unsigned compare_errors;

task automatic compare_next_states();
  compare_stop   = 0;
  compare_states = 0;
  compare_errors = 0;
  while (!compare_stop) begin
    @(negedge clk);
    if (bench.cut.u_logic.fault_enable) continue;
    compare_states++;
    if ((bench.cut.u_logic.gate_next != bench.cut.u_logic.reference_next ||
         bench.cut.u_logic.gate_observe != bench.cut.u_logic.reference_observe) &&
        compare_errors++ < 3) begin
      for (int unsigned f = 0; f < CUT_FLOPS; f++) begin
        if (bench.cut.u_logic.gate_next[f] != bench.cut.u_logic.reference_next[f]) begin
          tb_error($sformatf(
                   "cycle %0d: netlist next state differs from the behaviour at flop %0d", cycle, f
                   ));
          break;
        end
      end
      if (bench.cut.u_logic.gate_observe != bench.cut.u_logic.reference_observe) begin
        tb_error($sformatf(
                 "cycle %0d: observe-cell next state %0h on the netlist, %0h in the behaviour",
                 cycle,
                 bench.cut.u_logic.gate_observe,
                 bench.cut.u_logic.reference_observe
                 ));
      end
    end
  end
endtask

// Scan-out of every tick, with the X flags
bit record_stop;
chain_vec_t stream_value[$];
chain_vec_t stream_x[$];

task automatic record_stream();
  record_stop = 0;
  stream_value.delete();
  stream_x.delete();
  while (!record_stop) begin
    @(negedge clk);
    if (rst_n && |chain_shift_en) begin
      stream_value.push_back(cut_scan_out);
      stream_x.push_back(x_out);
    end
  end
endtask

// ============================================================================
// Sessions
// ============================================================================

// Registers, dump markers and goldens kept in the store from prepare_session
task automatic diag_reprogram();
  block_reset(2);
  @(negedge clk);
  program_registers(apb, cfg);
  for (int unsigned w = 0; w < cfg.intervals * MW; w++) begin
    apb.store_write(cfg.dump_base + w, dump_marker(w));
  end
endtask

task automatic diag_session(output bit posted);
  longint request_cycle;
  start_session(SRC_APB, request_cycle);
  wait_result(session_limit(cfg), posted);
endtask

// The stated session without a fault, goldens from the behavioural good machine
task automatic diag_prepare(amb_session_cfg session);
  diag_fault_off();
  block_reset(2);
  @(negedge clk);
  prepare_session(session);

  // Registers and store words read back against the table
  foreach (diag_reg[address]) begin
    bit [31:0] value;
    apb.read_ok(16'(address), value);
    if (value != diag_reg[address]) begin
      tb_error($sformatf(
               "register %03h reads %08h, the table has %08h", address, value, diag_reg[address]));
    end
  end
  foreach (diag_store[word]) begin
    word_t value;
    apb.store_read(word, value);
    if (value != diag_store[word]) begin
      tb_error($sformatf(
               "store word %0d reads %016h, the table has %016h", word, value, diag_store[word]));
    end
  end

  foreach (diag_golden[k]) begin
    if (k >= golden.size() || diag_golden[k] != golden[k]) begin
      tb_error($sformatf(
               "good-machine signature of interval %0d is %0h in the table, %0h here",
               k,
               diag_golden[k],
               k < golden.size() ? golden[k] : '0
               ));
    end
  end
endtask

// ============================================================================
// Tests
// ============================================================================

task automatic test_diag_good();
  amb_session_cfg session = new();
  bit             posted;
  outcome_t       outcome;
  if (!diag_read_table(diag_table_path(), session)) return;
  max_cycles = 4 * session_limit(session) + 200_000;
  diag_prepare(session);
  fork
    compare_next_states();
  join_none
  diag_session(posted);
  compare_stop = 1;
  @(negedge clk);
  if (!posted) return;
  outcome = expected_result(0);
  check_result(outcome, SRC_APB);
  check_complete_session();
  if (outcome.result != RESULT_PASS)
    tb_error("fault-free session on the gate-level CUT did not pass");
  if (compare_states < cfg.patterns()) begin
    tb_error($sformatf("next states compared in only %0d cycles", compare_states));
  end
  $display(
      "INFO diag_good [%s] %s, netlist and behaviour agree on the next state in %0d of %0d cycles",
      cfg.describe(), result_name(outcome.result), compare_states - compare_errors, compare_states);
endtask

// One short session on each CUT from the same state, scan-out compared tick by tick
task automatic test_diag_stream();
  amb_session_cfg                 session = keyon_cfg(INTERVALS < 2 ? INTERVALS : 2, 4, 0);
  logic           [CUT_FLOPS-1:0] start_value;
  chain_vec_t                     gate_value                                               [$];
  chain_vec_t                     gate_x                                                   [$];
  bit                             posted;
  longint                         compared = 0;
  int unsigned                    differences = 0;

  max_cycles = 4 * session_limit(session) + 200_000;
  for (int unsigned f = 0; f < CUT_FLOPS; f += 64) begin
    word_t word = rng.next();
    for (int unsigned b = 0; b < 64 && f + b < CUT_FLOPS; b++) start_value[f+b] = word[b];
  end

  for (int unsigned run = 0; run < 2; run++) begin
    diag_fault_off();
    bench.cut.u_logic.use_gates = run == 0;
    block_reset(2);
    @(negedge clk);
    bench.cut.force_state(start_value, '0);
    @(negedge clk);
    prepare_session(session);
    fork
      record_stream();
    join_none
    diag_session(posted);
    record_stop = 1;
    @(negedge clk);
    if (!posted) return;
    check_result(expected_result(0), SRC_APB);
    check_complete_session();
    if (run == 0) begin
      gate_value = stream_value;
      gate_x     = stream_x;
    end
  end
  bench.cut.u_logic.use_gates = 1'b1;

  if (gate_value.size() != stream_value.size() || gate_value.size() == 0) begin
    tb_error(
        $sformatf(
        "%0d ticks on the netlist, %0d on the behaviour", gate_value.size(), stream_value.size()));
    return;
  end
  foreach (gate_value[t]) begin
    chain_vec_t known = ~gate_x[t] & ~stream_x[t];
    compared += $countones(known);
    if (((gate_value[t] ^ stream_value[t]) & known) != '0 && differences++ < 3) begin
      tb_error($sformatf(
               "tick %0d: scan-out differs, %s",
               t,
               chain_diff(
                   stream_value[t] & known, gate_value[t] & known
               )
               ));
    end
  end
  $display("INFO diag_stream [%s] %0d ticks, %0d known scan-out bits compared, %0d ticks differ",
           cfg.describe(), gate_value.size(), compared, differences);
endtask

// Each selected fault in one session, with a block reset before it
task automatic test_diag();
  amb_session_cfg session = new();
  int unsigned    step = 1;
  int unsigned    offset = 0;
  int             single = -1;
  int unsigned    forced_value;
  bit             all_undetected = $test$plusargs("DIAG_UNDETECTED");
  int unsigned    run = 0;
  int unsigned    detected = 0;
  int unsigned    matched = 0;
  int unsigned    undetected = 0;
  int unsigned    undetected_passed = 0;
  int             selected                                           [$];

  if (!diag_read_table(diag_table_path(), session)) return;
  void'($value$plusargs("FAULT_STEP=%d", step));
  void'($value$plusargs("FAULT_OFFSET=%d", offset));
  if ($value$plusargs("FAULT_NET=%d", single) && single >= diag_id.size()) begin
    tb_error($sformatf("+FAULT_NET=%0d, the table holds %0d faults", single, diag_id.size()));
    return;
  end
  if (single >= 0 && $value$plusargs(
          "FAULT_VALUE=%d", forced_value
      ) && forced_value != diag_value[single]) begin
    tb_error($sformatf(
             "+FAULT_VALUE=%0d, the table has fault %s stuck at %0d",
             forced_value,
             diag_id[single],
             diag_value[single]
             ));
    return;
  end
  if (step == 0) step = 1;
  foreach (diag_id[i]) begin
    if (single >= 0 ? i == single : i % step == offset || (all_undetected && !diag_detected[i])) begin
      selected.push_back(i);
    end
  end
  max_cycles = longint'(selected.size() + 2) * (session_limit(session) + 20_000);
  diag_prepare(session);

  foreach (selected[n]) begin
    int i = selected[n];
    bit match;
    run++;
    diag_run_fault(i, match);
    if (diag_detected[i]) begin
      detected++;
      matched += match;
    end else begin
      undetected++;
      undetected_passed += match;
    end
  end

  $display("INFO diag faults run %0d, detected %0d, matched %0d, undetected %0d, passed %0d", run,
           detected, matched, undetected, undetected_passed);
  if (run == 0) tb_error("no fault selected");

  // Split runs leave the share of matches to the script that adds them up
  if (step == 1 && (single < 0 || diag_detected[single])) begin
    real percent = detected > 0 ? 100.0 * matched / detected : 0.0;
    $display("INFO diag matched %0d of %0d detected faults (%0.1f%%), %0d misses", matched,
             detected, percent, detected - matched);
    if (detected == 0 || 100 * matched < 98 * detected) begin
      tb_error($sformatf(
               "dumped signatures match for %0.1f%% of detected faults, 98%% required", percent));
    end
  end
endtask

// One fault against its table entry; misses are printed, not counted as errors
task automatic diag_run_fault(int index, output bit match);
  string name = $sformatf("%s %s sa%0d", diag_id[index], diag_net[index], diag_value[index]);
  bit posted;
  bit [31:0] status;
  bit [31:0] value;
  bit [255:0] map = '0;
  int first;
  word_t word;
  sig_t dumped;
  sig_t expected;

  diag_reprogram();
  diag_fault_on(index, diag_value[index]);
  diag_session(posted);
  diag_fault_off();
  match = 0;
  if (!posted) begin
    tb_error($sformatf("fault %s: no result", name));
    return;
  end

  // Block against the model that follows its scan-out
  check_result(expected_result(0), SRC_APB);
  check_complete_session();

  // Block against the table
  apb.read_ok(REG_STATUS, status);
  apb.read_ok(REG_FAIL_INTERVAL, value);
  first = value[31] ? int'(value[7:0]) : -1;
  for (int unsigned n = 0; n < (cfg.intervals + 31) / 32; n++) begin
    apb.read_ok(16'(REG_FAIL_MAP0 + 4 * n), value);
    map[32*n+:32] = value;
  end
  match = 1;
  if (!diag_detected[index]) begin
    if (status[3:2] != RESULT_PASS || first >= 0 || map != '0) begin
      tb_error($sformatf(
               "fault %s is undetected in the table, the session gives %s",
               name,
               result_name(
                   result_e'(status[3:2])
               )
               ));
      match = 0;
    end
  end else begin
    if (status[3:2] != RESULT_FAIL || first != diag_first[index] ||
        int'(sm_fail_interval) != diag_first[index]) begin
      $display("MISS %s: result %s, first failing interval %0d (pin %0d), table %0d", name,
               result_name(result_e'(status[3:2])), first, sm_fail_interval, diag_first[index]);
      match = 0;
    end
    if (map != diag_map[index]) begin
      $display("MISS %s: fail map %0h, table %0h", name, map, diag_map[index]);
      match = 0;
    end
  end
  for (int k = 0; k < int'(cfg.intervals); k++) begin
    for (int unsigned w = 0; w < MW; w++) begin
      apb.store_read(cfg.dump_base + k * MW + w, word);
      store.words[cfg.dump_base+k*MW+w] = word;
    end
    dumped   = store.get_sig(cfg.dump_base, k);
    expected = diag_sig[index*INTERVALS+k];
    if (dumped != expected) begin
      $display("MISS %s: interval %0d dumped %0h, C model %0h", name, k, dumped, expected);
      match = 0;
    end
  end
  $display("DIAG %s detected %0d result %s first %0d match %0d", name, diag_detected[index],
           result_name(result_e'(status[3:2])), first, match);
endtask

// ============================================================================
// Bisection runs
// ============================================================================

// Every selected fault in a session, then in a bisection run of its failing
// interval, or of the last interval when the session passes
task automatic test_diag_bisect();
  amb_session_cfg session = new();
  int unsigned    step = 1;
  int unsigned    offset = 0;
  int unsigned    sessions = 0;
  int unsigned    session_matched = 0;
  int unsigned    runs = 0;
  int unsigned    matched = 0;
  int unsigned    found = 0;
  int             selected                                           [$];

  if (!diag_read_table(diag_table_path(), session)) return;
  if (bisect_base < 0 || bisect_expected.size() == 0) begin
    tb_error("the table has no bisection lines");
    return;
  end
  void'($value$plusargs("FAULT_STEP=%d", step));
  void'($value$plusargs("FAULT_OFFSET=%d", offset));
  if (step == 0) step = 1;
  foreach (diag_id[i]) if (i % step == offset) selected.push_back(i);
  max_cycles = longint'(selected.size() + 2) * (session_limit(session) + run_limit(session) + 40_000);
  diag_prepare(session);

  // Prefix goldens of the table against the behavioural good machine
  for (int k = 0; k < int'(session.intervals); k++) begin
    for (int m = 1; m <= int'(session.interval_length); m++) begin
      sig_t value = gold_model.prefix_signature(k, m);
      if (!bisect_prefix.exists(bisect_key(k, m)) || bisect_prefix[bisect_key(k, m)] != value) begin
        tb_error($sformatf("prefix %0d of interval %0d is %0h here, missing or different in the table",
                           m, k, value));
      end
    end
  end

  foreach (selected[n]) begin
    int i = selected[n];
    bit match;
    sessions++;
    diag_run_fault(i, match);
    session_matched += match;
    if (!bisect_expected.exists(i)) begin
      tb_error($sformatf("fault %s has no bisect line", diag_id[i]));
      continue;
    end
    runs++;
    found += bisect_expected[i].cause == BISECT_FOUND;
    diag_run_bisect(i, match);
    matched += match;
  end

  $display("INFO diag_bisect faults run %0d, sessions matched %0d, runs %0d (%0d found in the table), runs matched %0d",
           sessions, session_matched, runs, found, matched);
  if (runs == 0) tb_error("no bisection run among the selected faults");
  if (session_matched != sessions) tb_error($sformatf("%0d of %0d sessions differ from the table",
                                                      sessions - session_matched, sessions));
  if (matched != runs) tb_error($sformatf("%0d of %0d bisection runs differ from the table",
                                          runs - matched, runs));
endtask

// One bisection run of a faulty CUT against its table entry and the
// scoreboard; misses are printed before the error count
task automatic diag_run_bisect(int index, output bit match);
  string           name = $sformatf("%s %s sa%0d", diag_id[index], diag_net[index], diag_value[index]);
  bisect_outcome_t expected = bisect_expected[index];
  bisect_outcome_t seen;
  kept_state_t     earlier;
  longint          request_cycle;
  bit              posted;
  bit [31:0]       status;
  bit [31:0]       pattern;
  bit [31:0]       value;
  sig_t            signature = '0;

  // Table of the interval from the kyupy good machine
  cfg.bisect_interval = bisect_interval[index];
  cfg.bisect_base     = bisect_base;
  for (int m = 1; m <= int'(cfg.interval_length); m++) begin
    store.put_sig(cfg.bisect_base, m - 1, bisect_prefix[bisect_key(cfg.bisect_interval, m)]);
    for (int unsigned w = 0; w < MW; w++) store_put(cfg.bisect_base + (m - 1) * MW + w);
  end
  apb.write_ok(REG_BISECT, cfg.bisect_word());
  apb.write_ok(REG_BISECT_BASE, 32'(cfg.bisect_base));

  read_kept(earlier);
  diag_fault_on(index, diag_value[index]);
  start_bisect(SRC_APB, request_cycle);
  wait_bisect(run_limit(cfg), posted);
  diag_fault_off();
  match = 0;
  if (!posted) return;

  // Block against the table
  apb.read_ok(REG_BISECT_STATUS, status);
  apb.read_ok(REG_BISECT_PATTERN, pattern);
  for (int unsigned w = 0; w < 4; w++) begin
    apb.read_ok(16'(REG_BISECT_SIG0 + 4 * w), value);
    for (int unsigned b = 0; b < 32; b++) if (32 * w + b < MISR_W) signature[32*w+b] = value[b];
  end
  match = status[4:2] == expected.cause && int'(status[12:8]) == expected.replays &&
          pattern == (expected.cause == BISECT_FOUND ? {1'b1, 7'd0, 24'(expected.pattern)} : 32'd0) &&
          signature == expected.signature;
  if (!match) begin
    $display("MISS %s: interval %0d cause %0d replays %0d pattern %0d (valid %0b) signature %0h, table cause %0d replays %0d pattern %0d signature %0h",
             name, cfg.bisect_interval, status[4:2], status[12:8], pattern[23:0], pattern[31],
             signature, expected.cause, expected.replays, expected.pattern, expected.signature);
  end

  // Block against the scoreboard's model, and what the run must leave
  seen = run_model.bisect_result();
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB));
  check_complete_run();
  $display("BISECT %s interval %0d cause %0d pattern %0d replays %0d (m %s) match %0d", name,
           cfg.bisect_interval, status[4:2], pattern[23:0], status[12:8], prefix_list(), match);
endtask

task automatic run_diag_test(string name);
  case (name)
    "diag":        test_diag();
    "diag_good":   test_diag_good();
    "diag_stream": test_diag_stream();
    "diag_bisect": test_diag_bisect();
    default:       tb_error($sformatf("unknown test %s", name));
  endcase
  diag_fault_off();
endtask

`else

task automatic run_diag_test(string name);
  tb_error($sformatf("test %s needs the gate-level CUT build", name));
endtask

`endif
