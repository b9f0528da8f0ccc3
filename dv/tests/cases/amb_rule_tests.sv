// ============================================================================
// amb_rule_tests.sv : result hold, store lock edges and early replay ends
// ============================================================================

// ============================================================================
// Result outputs between postings
// ============================================================================

// Changes of the six result outputs, sm_busy_o left out
typedef struct {
  longint      cycle;
  sm_outputs_t value;
} output_change_t;

output_change_t hold_changes[$];
longint         hold_busy_rise;
bit             hold_watching;

function automatic sm_outputs_t result_only(sm_outputs_t value);
  sm_outputs_t result = value;
  result.busy = 1'b0;
  return result;
endfunction

function automatic string result_text(sm_outputs_t value);
  return $sformatf("done %0b pass %0b fail %0b error %0b interval %0d source %0d", value.done, value.pass,
                   value.fail, value.error, value.fail_interval, value.source);
endfunction

task automatic hold_watch();
  sm_outputs_t last = result_only(sm_outputs);
  logic        busy_last = sm_busy;
  hold_changes.delete();
  hold_busy_rise = -1;
  while (hold_watching) begin
    @(negedge clk);
    if (sm_busy && !busy_last) hold_busy_rise = cycle;
    if (result_only(sm_outputs) != last) hold_changes.push_back('{cycle, result_only(sm_outputs)});
    last      = result_only(sm_outputs);
    busy_last = sm_busy;
  end
endtask

task automatic hold_watch_start();
  hold_watching = 1;
  fork
    hold_watch();
  join_none
  @(negedge clk);
endtask

task automatic hold_watch_stop();
  hold_watching = 0;
  wait_cycles(2);
endtask

// Golden k of the prepared session with bit 0 inverted in the store
task automatic hold_break_golden(int unsigned interval);
  golden[interval][0] = ~golden[interval][0];
  store.put_sig(cfg.gold_base, interval, golden[interval]);
  for (int unsigned w = 0; w < MW; w++) store_put(cfg.gold_base + interval * MW + w);
endtask

// A session of three intervals that fails in interval failing (passes when
// negative). Between the start and the posting the outputs may change only
// where sm_busy_o rises, to the cleared result with the new source, and
// together with sm_done_o, to the posted result.
task automatic hold_session(int failing, source_e source, bit clear_inside, string when);
  amb_session_cfg session = base_cfg(3, 2);
  longint         request_cycle;
  bit             posted;
  sm_outputs_t    expected;
  sm_outputs_t    started;
  outcome_t       outcome;
  prepare_session(session);
  if (failing >= 0) hold_break_golden(failing);
  hold_watch_start();
  start_session(source, request_cycle);

  // A clear while busy changes nothing
  if (clear_inside) begin
    wait_load(2);
    apb.write_ok(REG_CTRL, 32'h4);
  end
  wait_result(session_limit(session), posted);
  hold_watch_stop();
  if (!posted) return;

  outcome = expected_result(0);
  if (outcome.fail_interval != failing) begin
    tb_error($sformatf("%s: the model fails interval %0d, the session was set to fail %0d", when,
                       outcome.fail_interval, failing));
  end
  expected = '{busy: 1'b0, done: 1'b1, pass: failing < 0, fail: failing >= 0, error: 1'b0,
               fail_interval: failing < 0 ? 8'd0 : 8'(failing), source: SOURCE_W'(source)};
  started = '{busy: 1'b0, done: 1'b0, pass: 1'b0, fail: 1'b0, error: 1'b0, fail_interval: 8'd0,
              source: SOURCE_W'(source)};
  foreach (hold_changes[i]) begin
    output_change_t change = hold_changes[i];
    if (change.cycle == hold_busy_rise) begin
      if (change.value != started) begin
        tb_error($sformatf("%s: outputs at the accepted start in cycle %0d: %s", when, change.cycle,
                           result_text(change.value)));
      end
    end else if (change.cycle == done_cycle) begin
      if (change.value != expected) begin
        tb_error($sformatf("%s: posted %s in cycle %0d, expected %s", when, result_text(change.value),
                           change.cycle, result_text(expected)));
      end
    end else begin
      tb_error($sformatf("%s: outputs became %s in cycle %0d, %0d cycles before sm_done_o rose in cycle %0d", when,
                         result_text(change.value), change.cycle, done_cycle - change.cycle, done_cycle));
    end
  end
  if (hold_busy_rise < 0) tb_error($sformatf("%s: sm_busy_o did not rise", when));
  check_result(outcome, source);
  check_complete_session();
  tb_note($sformatf("%s: %0d output changes from the start to the posting in cycle %0d", when,
                    hold_changes.size(), done_cycle));
endtask

// A clear while idle empties the result in one step and keeps the source.
// From APB it acts in the cycle after the write ends, from the TDR six
// cycles after the update, and shows in one of the two cycles after that.
task automatic hold_clear(source_e port);
  sm_outputs_t earlier = result_only(sm_outputs);
  sm_outputs_t empty = '{busy: 1'b0, done: 1'b0, pass: 1'b0, fail: 1'b0, error: 1'b0, fail_interval: 8'd0,
                         source: earlier.source};
  longint      acting;
  longint      update_cycle;
  string       when = $sformatf("clear from source %0d while idle", port);
  hold_watch_start();
  if (port == SRC_TDR) begin
    tdr_write(REG_CTRL, 32'h4, update_cycle);
    acting = update_cycle + 6;
  end else begin
    apb.write_ok(REG_CTRL, 32'h4);
    acting = apb.last_cycle + 1;
  end
  wait_cycles(12);
  hold_watch_stop();
  if (hold_changes.size() != 1 || hold_changes[0].value != empty || hold_changes[0].cycle <= acting ||
      hold_changes[0].cycle > acting + 2) begin
    string seen = "";
    foreach (hold_changes[i]) seen = {seen, $sformatf(" [%0d: %s]", hold_changes[i].cycle,
                                                      result_text(hold_changes[i].value))};
    tb_error($sformatf("%s acting in cycle %0d, %s before: changes%s", when, acting, result_text(earlier),
                       hold_changes.size() == 0 ? string'(" none") : seen));
  end
endtask

// Session from sm_start_i and an APB clear that acts offset cycles after
// its posting cycle Q. The sequencer is idle from Q + 2, so only a clear
// from then on empties the result. span is the distance from the first
// cycle of sm_start_i to sm_done_o rising.
task automatic hold_clear_at_posting(longint span, int offset);
  longint first = cycle + 4;
  longint posting = first + span - 2;
  bit     posted;
  bit     emptied = offset >= 2;
  string  effect = emptied ? "emptied" : "kept";
  string  when = $sformatf("clear acting at Q+%0d", offset);
  arm_session();
  fork
    start_acting_in(SRC_SM, first + 1, 0);
    begin
      while (cycle < posting + offset - 4) @(negedge clk);
      apb.write_ok(REG_CTRL, 32'h4);
    end
  join
  wait_result(session_limit(cfg), posted);
  if (!posted) return;
  if (apb.last_cycle + 1 != posting + offset || done_cycle - 2 != posting) begin
    tb_error($sformatf("%s: clear acting in cycle %0d, posting in %0d, aimed at %0d and %0d", when,
                       apb.last_cycle + 1, done_cycle - 2, posting + offset, posting));
  end
  if (sm_done == emptied || sm_pass == emptied || sm_source != SRC_SM) begin
    tb_error($sformatf("%s: sm_done_o %0b sm_pass_o %0b sm_source_o %0d, the result %s", when, sm_done, sm_pass,
                       sm_source, effect));
  end
  if (!emptied) check_result(expected_result(0), SRC_SM);
  check_complete_session();
  tb_note($sformatf("%s: sm_done_o rose in cycle %0d, result %s", when, done_cycle, effect));
  wait_handshakes_done();
endtask

// Sessions failing in interval 1, 2 and 0, each followed by a clear or a
// new start, a passing session after a failing one, and clears at the
// posting
task automatic test_result_hold();
  amb_session_cfg session = base_cfg(1, 2);
  longint         first;
  longint         span;
  bit             posted;
  max_cycles = 3_000_000;
  if (INTERVALS < 3) tb_error("the build has fewer than 3 intervals");
  clear_results();
  hold_session(1, SRC_APB, 0, "golden of interval 1 inverted");
  hold_clear(SRC_APB);
  hold_session(2, SRC_APB, 1, "golden of interval 2 inverted, clear while busy");
  hold_session(0, SRC_SM, 0, "golden of interval 0 inverted, started over a failed result");
  hold_session(-1, SRC_APB, 0, "passing session started over a failed result");
  hold_clear(SRC_TDR);

  // Reference session for the posting cycle
  fixed_latencies();
  apb.idle_max = 0;
  prepare_session(session);
  arm_session();
  first = cycle + 4;
  start_acting_in(SRC_SM, first + 1, 0);
  wait_result(session_limit(cfg), posted);
  span = done_cycle - first;
  wait_handshakes_done();
  for (int offset = 0; offset <= 3; offset++) hold_clear_at_posting(span, offset);
endtask

// ============================================================================
// Store and register writes at the edges of the lock
// ============================================================================

localparam int unsigned LOCK_LANE = 0;

// Word written by the sweeps, above every region the sessions use
function automatic int unsigned lock_word();
  return STORE_WORDS - 1;
endfunction

longint lock_tdr_lead;
longint lock_client_lead;
longint lock_client_period;
longint lock_client_phase;

// Call-to-perform offsets: APB performs in the first access cycle, the TDR
// and the client four cycles after the cycle in which TCK falls in their
// update. The client's TCK runs free, so its calls are made on one phase.
task automatic lock_measure_leads();
  bit [31:0] value;
  longint    update_cycle;
  longint    call;
  longint    lead[2];
  apb.read_ok(REG_TIMEOUT1, value);
  @(negedge clk);
  call = cycle;
  tdr_write(REG_TIMEOUT1, value, update_cycle);
  lock_tdr_lead = update_cycle + 4 - call;

  ijtag_begin();
  ijtag_do($sformatf("iCall client.read_register 0x0 0x%08h", SPEC_ID));
  lock_client_period = ijtag_net.high_cycles + ijtag_net.low_cycles;
  for (int n = 0; n < 2; n++) begin
    longint update;
    lock_client_align(call);
    fork
      ijtag_write(REG_TIMEOUT1, value);
      lock_client_update(update);
    join
    lead[n] = update + 4 - call;
  end
  lock_client_lead = lead[0];
  if (lead[1] != lead[0]) tb_error($sformatf("client writes performed %0d and %0d cycles after their calls", lead[0],
                                             lead[1]));
  tb_note($sformatf("writes performed %0d cycles after the call from the TDR, %0d from the client", lock_tdr_lead,
                    lock_client_lead));
endtask

// First cycle after a rising TCK edge of the client's network
task automatic lock_client_align(output longint aligned);
  @(posedge ijtag_net.tck_o);
  #1;
  @(negedge clk);
  aligned           = cycle;
  lock_client_phase = aligned % lock_client_period;
endtask

// Cycle in which TCK falls in the client's next update
task automatic lock_client_update(output longint update);
  do begin
    @(negedge ijtag_net.tck_o);
  end while (!(ijtag_net.update_en_o && ijtag_net.select_o));
  update = cycle;
endtask

function automatic longint lock_lead(source_e port);
  case (port)
    SRC_TDR:   return lock_tdr_lead;
    SRC_IJTAG: return lock_client_lead;
    default:   return 2;
  endcase
endfunction

// Earliest call of a port at or after a cycle
function automatic longint lock_call_from(source_e port, longint earliest);
  longint call = earliest;
  if (port == SRC_IJTAG) begin
    while (call % lock_client_period != lock_client_phase) call++;
  end
  return call;
endfunction

// One write from a port called in a given cycle; returns the cycle in
// which it is performed
task automatic lock_port_write(source_e port, bit [15:0] address, bit [31:0] data, longint call,
                               output longint performed, output bit slverr);
  apb_result_t result;
  longint      update_cycle;
  slverr = 0;
  while (cycle < call) @(negedge clk);
  if (cycle != call) tb_error($sformatf("write to %04h called in cycle %0d, aimed at %0d", address, cycle, call));
  case (port)
    SRC_TDR: begin
      tdr_write(address, data, update_cycle);
      performed = update_cycle + 4;
    end
    SRC_IJTAG: begin
      fork
        ijtag_write(address, data);
        lock_client_update(update_cycle);
      join
      performed = update_cycle + 4;
    end
    default: begin
      apb.access(1'b1, address, data, 4'b1111, result);
      performed = result.last_cycle - result.waits;
      slverr    = result.slverr;
    end
  endcase
endtask

// Error flag of the last TDR or client command, which must be a write to
// the address given
task automatic lock_port_flag(source_e port, bit [15:0] address, bit refused, string when);
  bit [TDR_BITS-1:0] captured;
  longint            update_cycle;
  if (port == SRC_TDR) begin
    tdr_scan({1'b0, 1'b0, REG_ID, 32'd0}, captured, update_cycle);
    if (captured[49] != refused || !captured[48] || captured[47:32] != address) begin
      tb_error($sformatf("%s: TDR captured error %0b write %0b address %04h, expected error %0b for a write to %04h",
                         when, captured[49], captured[48], captured[47:32], refused, address));
    end
    wait_cycles(16);
  end else if (port == SRC_IJTAG) begin
    ijtag_do($sformatf("iCall client.check_command 0x%0h 1 %0d", address, refused));
  end
endtask

function automatic string lock_edge_text(bit at_end, longint offset);
  string side = at_end ? "Q" : "A";
  string sign = offset < 0 ? "-" : "+";
  return $sformatf("%s%s%0d", side, sign, offset < 0 ? -offset : offset);
endfunction

// Store lane or TIMEOUT1 written at a cycle next to an edge of the lock,
// with inject_even pending for a store write. The write is refused exactly
// when it is performed from A + 1 to Q + 1, A being the cycle in which the
// start or request acts and Q the posting cycle.
task automatic lock_check(source_e port, bit store_kind, bit [31:0] old_value, bit [31:0] new_value,
                          longint performed, bit slverr, longint acting, longint posting, string when);
  bit        refused = performed >= acting + 1 && performed <= posting + 1;
  string     verdict = refused ? "refused" : "taken";
  bit [15:0] address = store_kind ? lane_address(lock_word(), LOCK_LANE) : REG_TIMEOUT1;
  bit [31:0] value;
  bit        error;
  if (port == SRC_APB && slverr != refused) begin
    tb_error($sformatf("%s: PSLVERR %0b, the write must be %s", when, slverr, verdict));
  end
  lock_port_flag(port, address, refused, when);
  if (store_kind) begin
    check_pending(refused ? 4'b0001 : 4'b0000, when);
    check_lane_image(lock_word(), LOCK_LANE, refused ? 2'b00 : 2'b01, when);
    apb.read(address, value, error);
    if (value != (refused ? old_value : new_value) || error == refused) begin
      string how = refused ? "as before" : "with its injected parity";
      tb_error($sformatf("%s: store lane reads %08h (PSLVERR %0b), expected %08h %s", when, value, error,
                         refused ? old_value : new_value, how));
    end

    // The first write takes a bit still pending, the second leaves the lane clean
    apb.write_ok(address, old_value);
    apb.write_ok(address, old_value);
    check_pending(4'b0000, {when, ", after the lane was written back"});
  end else begin
    apb.read_ok(REG_TIMEOUT1, value);
    if (value != (refused ? old_value : new_value)) begin
      tb_error($sformatf("%s: TIMEOUT1 %08h, expected %08h", when, value, refused ? old_value : new_value));
    end
    apb.write_ok(REG_TIMEOUT1, old_value);
  end
  tb_note($sformatf("%s: performed in cycle %0d, start acts in %0d, posting in %0d, %s", when, performed, acting,
                    posting, verdict));
endtask

// Session started from sm_start_i, with a write from the port performed
// offset cycles after the start acts (at_end 0) or after the posting cycle
// (at_end 1). span is the distance from the first cycle of sm_start_i to
// sm_done_o rising.
task automatic lock_session_write(source_e port, bit store_kind, bit at_end, int offset, longint span);
  bit [15:0] address = store_kind ? lane_address(lock_word(), LOCK_LANE) : REG_TIMEOUT1;
  bit [31:0] old_value;
  bit [31:0] new_value = 32'h0000_0140 + 32'(offset + 2) + (store_kind ? 32'hA5A5_0000 : 32'h0);
  longint    call;
  longint    performed;
  longint    first;
  longint    posting;
  bit        slverr;
  bit        posted;
  string     kind = store_kind ? "store" : "register";
  string     when = $sformatf("%s %s write at %s of a session", port_name(port), kind,
                              lock_edge_text(at_end, offset));
  apb.read_ok(address, old_value);
  if (store_kind) apb.write_ok(REG_CTRL, 32'd1 << INJECT_EVEN_BIT);
  arm_session();

  // The write is aimed at X, and sm_start_i so that A or Q lies offset
  // cycles before X
  call = lock_call_from(port, cycle + 4);
  forever begin
    first = call + lock_lead(port) - offset - (at_end ? span - 2 : 1);
    if (first > cycle + 1) break;
    call = lock_call_from(port, call + 1);
  end
  fork
    lock_port_write(port, address, new_value, call, performed, slverr);
    start_acting_in(SRC_SM, first + 1, 0);
  join
  wait_result(session_limit(cfg), posted);
  if (!posted) return;
  posting = done_cycle - 2;
  if (performed - (at_end ? posting : first + 1) != offset) begin
    tb_error($sformatf("%s: performed in cycle %0d, start acting in %0d, posting in %0d, aimed at offset %0d", when,
                       performed, first + 1, posting, offset));
  end
  check_result(expected_result(0), SRC_SM);
  check_complete_session();
  lock_check(port, store_kind, old_value, new_value, performed, slverr, first + 1, posting, when);
  wait_handshakes_done();
endtask

// Bisection run requested from the TDR, with an APB write performed offset
// cycles after the request acts or after the run's posting cycle. span is
// the distance from the acting request to the posting cycle.
task automatic lock_run_write(bit store_kind, bit at_end, int offset, longint span, bisect_outcome_t expected);
  bit [15:0]       address = store_kind ? lane_address(lock_word(), LOCK_LANE) : REG_TIMEOUT1;
  bit [31:0]       old_value;
  bit [31:0]       new_value = 32'h0000_0180 + 32'(offset + 2) + (store_kind ? 32'h5A5A_0000 : 32'h0);
  bisect_outcome_t seen;
  longint          request_call;
  longint          acting;
  longint          update_cycle;
  longint          performed;
  longint          posting;
  bit              slverr;
  bit              posted;
  string           kind = store_kind ? "store" : "register";
  string           when = $sformatf("APB %s write at %s of a run", kind, lock_edge_text(at_end, offset));
  apb.read_ok(address, old_value);
  if (store_kind) apb.write_ok(REG_CTRL, 32'd1 << INJECT_EVEN_BIT);
  apb.write_ok(REG_IRQ_STATUS, 32'h10);
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  arm_bisect();
  run_busy      = 1;
  run_watch_irq = 1;
  request_call  = cycle + 4;
  acting        = request_call + lock_tdr_lead + 2;
  fork
    begin
      while (cycle < request_call) @(negedge clk);
      tdr_write(REG_CTRL, 32'h8, update_cycle);
    end
    lock_port_write(SRC_APB, address, new_value, acting + (at_end ? span : 0) + offset - 2, performed, slverr);
  join
  wait_bisect(run_limit(cfg), posted);
  if (!posted) return;
  posting = irq_rise_cycle - 3;
  if (update_cycle + 6 != acting || posting != acting + span || performed != (at_end ? posting : acting) + offset) begin
    tb_error($sformatf("%s: request acting in %0d, posting in %0d, write performed in %0d, aimed at %0d, %0d and %0d",
                       when, update_cycle + 6, posting, performed, acting, acting + span,
                       acting + (at_end ? span : 0) + offset));
  end
  seen = run_model.bisect_result();
  if (seen != expected) tb_error($sformatf("%s: model run differs from the prediction", when));
  check_bisect_registers(seen);
  check_complete_run();
  lock_check(SRC_APB, store_kind, old_value, new_value, performed, slverr, acting, posting, when);
  wait_handshakes_done();
endtask

// Writes from APB, the TDR and the client at A - 1 to A + 2 and at Q to
// Q + 3 of sessions, and from APB at the same offsets of bisection runs,
// each as a store write and as a programming-register write
task automatic test_meet_store_lock();
  amb_session_cfg  session = base_cfg(1, 2);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  source_e         ports[3] = '{SRC_APB, SRC_TDR, SRC_IJTAG};
  longint          first;
  longint          update_cycle;
  longint          span;
  longint          acting;
  bit              posted;
  max_cycles   = 4_000_000;
  apb.idle_max = 0;
  fixed_latencies();
  fresh_log();
  apb.write_ok(lane_address(lock_word(), LOCK_LANE), 32'h0BAD_F00D);
  lock_measure_leads();

  // Reference session: sm_start_i to sm_done_o
  prepare_session(session);
  arm_session();
  first = cycle + 4;
  start_acting_in(SRC_SM, first + 1, 0);
  wait_result(session_limit(cfg), posted);
  span = done_cycle - first;
  check_result(expected_result(0), SRC_SM);
  check_complete_session();
  wait_handshakes_done();
  tb_note($sformatf("reference session: sm_done_o rises %0d cycles after sm_start_i", span));

  foreach (ports[p]) begin
    for (int kind = 1; kind >= 0; kind--) begin
      for (int offset = -1; offset <= 2; offset++) lock_session_write(ports[p], kind[0], 0, offset, span);
      for (int offset = 0; offset <= 3; offset++) lock_session_write(ports[p], kind[0], 1, offset, span);
    end
  end

  // Reference run from the TDR: acting request to posting cycle
  fail_at_pattern(bisect_cfg(2, 2), 1, expected);
  apb.write_ok(REG_IRQ_STATUS, 32'h10);
  apb.write_ok(REG_IRQ_ENABLE, 32'h10);
  arm_bisect();
  run_busy      = 1;
  run_watch_irq = 1;
  tdr_write(REG_CTRL, 32'h8, update_cycle);
  acting = update_cycle + 6;
  wait_bisect(run_limit(cfg), posted);
  span = irq_rise_cycle - 3 - acting;
  seen = run_model.bisect_result();
  if (seen != expected) tb_error("reference run differs from the prediction");
  check_bisect_registers(seen);
  check_complete_run();
  wait_handshakes_done();
  tb_note($sformatf("reference run: posting %0d cycles after the request acts", span));

  for (int kind = 1; kind >= 0; kind--) begin
    for (int offset = -1; offset <= 2; offset++) lock_run_write(kind[0], 0, offset, span, expected);
    for (int offset = 0; offset <= 3; offset++) lock_run_write(kind[0], 1, offset, span, expected);
  end
  flip_load = -1;
endtask

// ============================================================================
// Replay ending below P in launch-on-shift
// ============================================================================

// Run from APB checked as run_bisect checks it, with the store left out of
// the comparison because the run writes none of it
task automatic short_run(bisect_outcome_t expected, output bisect_outcome_t seen);
  kept_state_t earlier;
  longint      request_cycle;
  bit          posted;
  read_kept(earlier, 0);
  start_bisect(SRC_APB, request_cycle);
  wait_bisect(run_limit(cfg), posted);
  seen = run_model.bisect_result();
  if (!posted) return;
  if (seen != expected) begin
    tb_error($sformatf("model run: cause %0d pattern %0d after %0d replays, expected cause %0d pattern %0d after %0d",
                       seen.cause, seen.pattern, seen.replays, expected.cause, expected.pattern, expected.replays));
  end
  check_bisect_registers(seen);
  check_kept(earlier, log_entry(-1, 0, SRC_APB), 0);
  check_complete_run();
endtask

// A launch-on-shift session of three intervals of one pattern, HOLD 0, and
// a run on interval k, whose only replay ends at load E = k + 1 below P. The
// table is right, or the session's pattern k fails and the run finds it.
task automatic los_short_replay(int unsigned divider, int unsigned interval, bit failing);
  amb_session_cfg  session = base_cfg(3, 1);
  bisect_outcome_t expected;
  bisect_outcome_t seen;
  session.hold    = 0;
  session.divider = 2'(divider);
  session.settle  = 2;
  session.set_capture_mode(LAUNCH_ON_SHIFT);
  place_or_fail(session);
  if (failing) begin
    fail_at_pattern(session, interval, expected);
  end else begin
    prepare_session(session);
    run_prepared_measured(SRC_APB);
    prepare_bisect(interval);
    expected = run_model.bisect_predict();
    if (expected.cause != BISECT_NOT_REPRODUCED) begin
      tb_error($sformatf("model predicts cause %0d for a passing session", expected.cause));
    end
    expected = passing_outcome();
  end
  short_run(expected, seen);
  flip_load = -1;
  tb_note($sformatf("d=%0d k=%0d %s: replay ended at load %0d of %0d, cause %0d", 1 << divider, interval,
                    failing ? string'("failing") : string'("passing"), interval + 1, cfg.patterns(), seen.cause));
endtask

task automatic test_bisect_los_replay_end();
  max_cycles = 4_000_000;
  if (SE_PIPE < 1 || INTERVALS < 3) tb_error("the build has no scan-enable pipeline or fewer than 3 intervals");
  for (int unsigned divider = 0; divider < 4; divider++) begin
    los_short_replay(divider, 0, 0);
    los_short_replay(divider, 0, 1);
    los_short_replay(divider, 1, 0);
  end
endtask

// ============================================================================
// Dispatch
// ============================================================================

task automatic run_rule_test(string name);
  case (name)
    "result_hold":           test_result_hold();
    "meet_store_lock":       test_meet_store_lock();
    "bisect_los_replay_end": test_bisect_los_replay_end();
    default:                 tb_error($sformatf("unknown test %s", name));
  endcase
endtask
