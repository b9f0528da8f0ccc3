// ============================================================================
// tb_amb_hs4.sv : handshake requester against a 4-phase pin reference
// ============================================================================

module tb_amb_hs4 #(
    parameter int unsigned ACK_SYNC = 2,
    parameter int unsigned RESETS   = 1500
);

  // ==========================================================================
  // Timing and limits
  // ==========================================================================

  // Times in ps, the clock rises at CLK_PS/2 + k*CLK_PS
  localparam int unsigned CLK_PS = 3200;
  localparam int unsigned MAX_DELAY = 12;
  localparam int unsigned MAX_HOLD = 20;
  localparam int unsigned HOLD_REPEATS = 4;
  localparam int unsigned MIN_RESETS = 20;
  localparam int unsigned ERROR_LIMIT = 20;

  // Longest wait for an acknowledge, or for the end of a handshake, while the
  // responder keeps to its delays: a stale acknowledge held MAX_HOLD cycles,
  // one responder delay each way and the synchronizer on both samples
  localparam int unsigned PROGRESS_LIMIT = MAX_HOLD + 2 * MAX_DELAY + 2 * ACK_SYNC + 12;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic clk;
  logic rst_n;
  logic need;
  logic ack_pin;
  logic ack_sync;
  logic req;
  logic acked;
  logic idle;

  amb_sync #(
      .WIDTH (1),
      .STAGES(ACK_SYNC)
  ) u_ack_sync (
      .clk_i (clk),
      .rst_ni(rst_n),
      .d_i   (ack_pin),
      .q_o   (ack_sync)
  );

  amb_hs4 #(
      .ACK_SYNC(ACK_SYNC)
  ) u_dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .need_i (need),
      .ack_i  (ack_sync),
      .req_o  (req),
      .acked_o(acked),
      .idle_o (idle)
  );

  `include "amb_unit_check.svh"

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Errors and cover counts
  // ==========================================================================

  typedef enum int {
    PHASE_IDLE,
    PHASE_REQUESTING,
    PHASE_ACKNOWLEDGED,
    PHASE_COMPLETING,
    PHASE_COUNT
  } phase_e;

  typedef enum int {
    COV_STALE_RELEASE,
    COV_STALE_WAITED,
    COV_WITHDRAWN,
    COV_LATE_NEED,
    COV_HANDSHAKES,
    COV_COUNT
  } cover_e;

  int unsigned reset_in_phase[PHASE_COUNT];
  int unsigned covered       [COV_COUNT];
  int unsigned hold_runs     [MAX_HOLD+1];

  // Handshake phase as the ports show it
  function automatic phase_e port_phase();
    if (req) return acked ? PHASE_ACKNOWLEDGED : PHASE_REQUESTING;
    return idle ? PHASE_IDLE : PHASE_COMPLETING;
  endfunction

  // ==========================================================================
  // Pin samples since the last reset
  // ==========================================================================

  // Entry k holds the pins at the (k+1)-th rising edge of clk after rst_n rose
  bit ack_samples [$];
  bit need_samples[$];

  always @(posedge clk) begin
    if (rst_n) begin
      ack_samples.push_back(ack_pin);
      need_samples.push_back(need);
    end
  end

  always @(negedge rst_n) begin
    ack_samples.delete();
    need_samples.delete();
  end

  // Pin sample of the acknowledge at edge number edge_index, if there is one
  function automatic bit ack_at(int edge_index, output bit value);
    value = 1'b0;
    if (edge_index < 1 || edge_index > ack_samples.size()) return 1'b0;
    value = ack_samples[edge_index-1];
    return 1'b1;
  endfunction

  // ==========================================================================
  // Reference of the 4-phase rule
  // ==========================================================================

  // Checked after each falling edge of clk, before the testbench drives. The
  // state at that time was set by rising edge e, which used the acknowledge
  // sampled at edge e - ACK_SYNC. A request may rise at edge e only when that
  // sample was taken after the reset and was low, and may fall only when a
  // sample taken after its rise, by edge e - ACK_SYNC, was high.
  bit          req_before;
  int          rise_edge;
  int unsigned need_wait;
  int unsigned done_wait;

  task automatic check_pins();
    int edge_now;
    bit value;
    bit found;
    bit seen_high;

    if (!rst_n) begin
      if (req !== 1'b0 || acked !== 1'b0 || idle !== 1'b0) begin
        fail($sformatf("in reset req %b acked %b idle %b, expected 0 0 0", req, acked, idle));
      end
      req_before = 1'b0;
      need_wait  = 0;
      done_wait  = 0;
      return;
    end

    edge_now = ack_samples.size();

    if (!req_before && req) begin
      found = ack_at(edge_now - ACK_SYNC, value);
      if (!found) begin
        fail($sformatf("req rose at edge %0d before any acknowledge sample after the reset",
                       edge_now));
      end else if (value) begin
        fail($sformatf("req rose at edge %0d with the acknowledge seen high", edge_now));
      end
      if (edge_now < 1 || !need_samples[edge_now-1]) begin
        fail($sformatf("req rose at edge %0d without need", edge_now));
      end
      rise_edge = edge_now;
    end

    if (req_before && !req) begin
      seen_high = 1'b0;
      for (int s = rise_edge + 1; s <= edge_now - int'(ACK_SYNC); s++) begin
        if (ack_at(s, value) && value) seen_high = 1'b1;
      end
      if (!seen_high) begin
        fail($sformatf("req withdrawn at edge %0d before the acknowledge was seen high",
                       edge_now));
      end
      if (need_samples[edge_now-1]) begin
        fail($sformatf("req fell at edge %0d with need high", edge_now));
      end
    end

    // acked_o shows the synchronized acknowledge while the request is high
    found = ack_at(edge_now - ACK_SYNC + 1, value);
    if (acked !== (req && found && value)) begin
      fail($sformatf("acked %b at edge %0d, expected %b", acked, edge_now, req && found && value));
    end

    // Idle means complete: no request and the acknowledge seen low
    found = ack_at(edge_now - ACK_SYNC, value);
    if (idle && (req || !found || value)) begin
      fail($sformatf("idle at edge %0d with req %b, acknowledge sample %s", edge_now, req,
                     found ? (value ? "high" : "low") : "missing"));
    end

    // Progress while the responder keeps to its delays
    need_wait = (need && !acked) ? need_wait + 1 : 0;
    done_wait = (!need && !idle) ? done_wait + 1 : 0;
    if (need_wait == PROGRESS_LIMIT) begin
      fail($sformatf("need high for %0d cycles without an acknowledge", PROGRESS_LIMIT));
    end
    if (done_wait == PROGRESS_LIMIT) begin
      fail($sformatf("need low for %0d cycles without reaching idle", PROGRESS_LIMIT));
    end

    if (req_before && req && !acked && !need) covered[COV_WITHDRAWN]++;
    if (req_before && !req) covered[COV_HANDSHAKES]++;
    req_before = req;
  endtask

  // ==========================================================================
  // Responder
  // ==========================================================================

  // A 4-phase responder on its own reset, with random delays. It samples req
  // at the rising edge and drives the acknowledge at the falling edge, and
  // raises it only while it still sees the request.
  typedef enum int {
    RESP_LOW,
    RESP_RISE,
    RESP_HIGH,
    RESP_FALL
  } resp_state_e;

  resp_state_e resp_state = RESP_LOW;
  int unsigned resp_wait = 0;
  int unsigned resp_delay_max = MAX_DELAY;
  bit          resp_frozen = 1'b0;
  bit          req_sampled = 1'b0;

  always @(posedge clk) req_sampled <= req;

  task automatic respond();
    if (resp_frozen) return;
    unique case (resp_state)
      RESP_LOW: begin
        if (req_sampled) begin
          resp_wait  = rnd_between(0, int'(resp_delay_max));
          resp_state = RESP_RISE;
        end
      end
      RESP_HIGH: begin
        if (!req_sampled) begin
          resp_wait  = rnd_between(0, int'(resp_delay_max));
          resp_state = RESP_FALL;
        end
      end
      default: ;
    endcase

    unique case (resp_state)
      RESP_RISE: begin
        if (!req_sampled) begin
          resp_state = RESP_LOW;
        end else if (resp_wait == 0) begin
          ack_pin    = 1'b1;
          resp_state = RESP_HIGH;
        end else begin
          resp_wait--;
        end
      end
      RESP_FALL: begin
        if (req_sampled) begin
          resp_state = RESP_HIGH;
        end else if (resp_wait == 0) begin
          ack_pin    = 1'b0;
          resp_state = RESP_LOW;
        end else begin
          resp_wait--;
        end
      end
      default: ;
    endcase
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // Need follows a random session that holds it for a while or withdraws it
  int unsigned need_count = 0;
  int unsigned need_high_max = 40;
  int unsigned need_low_max = 30;

  task automatic drive_need();
    if (need_count != 0) begin
      need_count--;
      return;
    end
    if (!need && rst_n && !idle) covered[COV_LATE_NEED]++;
    need = !need;
    need_count = need ? rnd_between(0, int'(need_high_max)) : rnd_between(0, int'(need_low_max));
  endtask

  // One clock cycle with every drive at the falling edge. A pending reset
  // is released at the falling edge once it has lasted its rising edges.
  int unsigned reset_edges = 0;
  bit          reset_pending = 1'b0;
  bit          stale_armed = 1'b0;
  int unsigned stale_hold = 0;
  bit          hold_need = 1'b0;

  task automatic cycle();
    @(negedge clk);
    if (!rst_n && reset_pending) begin
      if (reset_edges == 0) begin
        rst_n         = 1'b1;
        reset_pending = 1'b0;
        resp_frozen   = 1'b0;
        if (ack_pin) covered[COV_STALE_RELEASE]++;
      end else begin
        reset_edges--;
      end
    end

    check_pins();
    respond();
    if (!hold_need) drive_need();
  endtask

  // Called at a falling edge of clk. The reset falls before or after the
  // next rising edge and stays low across one to four rising edges. An armed
  // stale case raises the acknowledge and need as the reset falls.
  task automatic start_reset();
    int unsigned offset;
    offset = rnd_between(1, CLK_PS / 2 - 1);
    if (chance(30)) offset += CLK_PS / 2;
    reset_edges   = rnd_between(0, 3) + (offset > CLK_PS / 2 ? 1 : 0);
    reset_pending = 1'b1;
    fork
      begin
        #(offset);
        reset_in_phase[port_phase()]++;
        rst_n      = 1'b0;
        req_before = 1'b0;
        need_wait  = 0;
        done_wait  = 0;
        if (stale_armed) begin
          ack_pin     = 1'b1;
          resp_state  = RESP_FALL;
          resp_wait   = stale_hold;
          resp_frozen = 1'b1;
          need        = 1'b1;
          hold_need   = 1'b1;
          stale_armed = 1'b0;
        end
      end
    join_none
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) cycle();
  endtask

  task automatic wait_reset_done();
    do cycle(); while (reset_pending);
  endtask

  // A reset with the acknowledge high and need high from the first cycle
  // after it. The responder keeps the acknowledge high for hold cycles after
  // the reset ends.
  task automatic stale_reset(int unsigned hold);
    stale_hold  = hold;
    stale_armed = 1'b1;
    start_reset();
    wait_reset_done();

    while (!acked && need_wait < PROGRESS_LIMIT + 2) cycle();
    if (acked) covered[COV_STALE_WAITED]++;
    hold_runs[hold]++;
    hold_need  = 1'b0;
    need_count = 0;
    run_cycles(rnd_between(0, 20));
  endtask

  // A reset in the given phase, once the ports show it
  task automatic phase_reset(phase_e target);
    int unsigned tries = 0;
    while (port_phase() != target && tries < 200) begin
      cycle();
      tries++;
    end
    start_reset();
    wait_reset_done();
    run_cycles(rnd_between(0, 8));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    cover_e kind;
    bit     missing;

    rnd_seed({$urandom, $urandom});
    rst_n         = 1'b0;
    reset_pending = 1'b1;
    need          = 1'b0;
    ack_pin       = 1'b0;
    repeat (3) @(negedge clk);
    run_cycles(10);

    // Stale acknowledges at every hold
    for (int unsigned hold = 0; hold <= MAX_HOLD; hold++) begin
      repeat (HOLD_REPEATS) stale_reset(hold);
    end

    // Random traffic with resets in every phase
    for (int unsigned r = 0; r < RESETS; r++) begin
      resp_delay_max = chance(30) ? 1 : MAX_DELAY;
      need_high_max  = chance(50) ? 6 : 40;
      need_low_max   = chance(50) ? 3 : 30;
      if (chance(10)) stale_reset(rnd_between(0, MAX_HOLD));
      else phase_reset(phase_e'(rnd(PHASE_COUNT)));
      run_cycles(rnd_between(0, 60));
    end

    // Drain and check the last handshake completes
    hold_need = 1'b1;
    need = 1'b0;
    run_cycles(PROGRESS_LIMIT + 4);
    if (!idle) fail("not idle at the end");

    missing = 1'b0;
    for (int p = 0; p < PHASE_COUNT; p++) begin
      $display("  reset in %-20s %0d", phase_e'(p), reset_in_phase[p]);
      if (reset_in_phase[p] < MIN_RESETS) begin
        $display("ERROR: fewer than %0d resets in %s", MIN_RESETS, phase_e'(p));
        missing = 1'b1;
      end
    end
    for (int c = 0; c < COV_COUNT; c++) begin
      kind = cover_e'(c);
      if (case_missing(kind.name(), 20, covered[c])) missing = 1'b1;
    end
    for (int h = 0; h <= MAX_HOLD; h++) begin
      if (hold_runs[h] < HOLD_REPEATS) begin
        $display("ERROR: stale acknowledge held %0d cycles run %0d times", h, hold_runs[h]);
        missing = 1'b1;
      end
    end

    $display("ACK_SYNC %0d, resets %0d, errors %0d", ACK_SYNC, RESETS, errors);
    finish_unit("tb_amb_hs4", missing);
  end

  // Watchdog
  initial watchdog("tb_amb_hs4", (longint'(RESETS) + 200) * longint'(400 * CLK_PS));

endmodule
