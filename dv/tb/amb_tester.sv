// ============================================================================
// amb_tester.sv : tester channels answering chan_in_req_o
// ============================================================================

module amb_tester
  import amb_tb_pkg::*;
(
  input  logic                clk_i,
  input  logic                rst_ni,
  input  longint              cycle_i,
  input  logic                chan_in_req_i,
  input  logic                isolate_i,
  input  logic [CHAINS-1:0]   chain_shift_en_i,
  output logic [CHANNELS-1:0] chan_in_o
);

  // ==========================================================================
  // Session knobs
  // ==========================================================================

  amb_rng            rng;
  bit [CHANNELS-1:0] words[$];
  bit                from_pins;
  int unsigned       warmup;
  int unsigned       length;
  int unsigned       patterns;
  int unsigned       total;
  longint            quiet_from = -1;

  // Counts of the current session
  int unsigned       requested;
  int unsigned       answered;
  int unsigned       ticks;
  longint            due[$];
  bit                reported_outside;
  bit                reported_excess;
  bit                reported_ahead;
  bit                reported_quiet;
  bit                reported_isolate;
  logic              isolate_q;

  function automatic void arm(bit pins, int unsigned warmup_ticks, int unsigned load_length,
                              int unsigned load_count, bit [CHANNELS-1:0] queue[$]);
    from_pins        = pins;
    warmup           = warmup_ticks;
    length           = load_length;
    patterns         = load_count;
    total            = pins ? load_count * (warmup_ticks + load_length) + load_length : 0;
    words            = queue;
    quiet_from       = -1;
    requested        = 0;
    answered         = 0;
    ticks            = 0;
    reported_outside = 0;
    reported_excess  = 0;
    reported_ahead   = 0;
    reported_quiet   = 0;
    reported_isolate = 0;
    due.delete();
  endfunction

  // No session of the pins: every request is an error
  function automatic void disarm();
    bit [CHANNELS-1:0] none[$];
    arm(0, 0, 1, 0, none);
  endfunction

  // ==========================================================================
  // Request accounting
  // ==========================================================================

  // Word consumed by visible (shift) tick number n of the session
  function automatic longint word_of_tick(int unsigned tick);
    int unsigned load  = tick / length;
    int unsigned index = tick % length;
    if (load < patterns) return longint'(load) * (warmup + length) + warmup + index;
    return longint'(patterns) * (warmup + length) + index;
  endfunction

  // Warm-up ticks are not seen at the ports, so the words consumed so far are
  // bounded by the word of the next shift tick.
  function automatic longint consumed_bound();
    if (ticks >= patterns * length + length) return total;
    return word_of_tick(ticks);
  endfunction

  function automatic void take_request();
    longint ahead;
    if (!from_pins) begin
      if (!reported_outside) begin
        tb_error($sformatf("chan_in_req_o high in cycle %0d outside a top-up session from the pins",
                           cycle_i));
      end
      reported_outside = 1;
      return;
    end
    requested++;
    if (!(isolate_i && isolate_q) && !reported_isolate) begin
      tb_error($sformatf("chan_in_req_o high in cycle %0d, before the cycle after isolate_o rose",
                         cycle_i));
      reported_isolate = 1;
    end
    if (quiet_from >= 0 && cycle_i >= quiet_from && !reported_quiet) begin
      tb_error($sformatf("chan_in_req_o high in cycle %0d, after the abort request of cycle %0d",
                         cycle_i, quiet_from - 2));
      reported_quiet = 1;
    end
    if (requested > total && !reported_excess) begin
      tb_error($sformatf("request %0d in cycle %0d, the session has %0d words", requested, cycle_i,
                         total));
      reported_excess = 1;
    end
    ahead = longint'(requested) - consumed_bound();
    if (ahead > longint'(CHAN_BUFFER) && !reported_ahead) begin
      tb_error($sformatf("request %0d in cycle %0d runs %0d words ahead of shift tick %0d, limit %0d",
                         requested, cycle_i, ahead, ticks, CHAN_BUFFER));
      reported_ahead = 1;
    end
  endfunction

  // ==========================================================================
  // Channel pins
  // ==========================================================================

  // A request in cycle x is answered in cycle x + 2, every other cycle carries noise
  always @(negedge clk_i) begin
    if (!rst_ni) begin
      due.delete();
      chan_in_o <= '0;
      isolate_q = 1'b0;
    end else begin
      if (due.size() > 0 && due[0] == cycle_i) begin
        void'(due.pop_front());
        chan_in_o <= answered < words.size() ? words[answered] : CHANNELS'(rng.next());
        answered++;
      end else begin
        chan_in_o <= CHANNELS'(rng.next());
      end
      if (|chain_shift_en_i) ticks++;
      if (chan_in_req_i) begin
        due.push_back(cycle_i + 2);
        take_request();
      end
      isolate_q = isolate_i;
    end
  end

  // ==========================================================================
  // End of session
  // ==========================================================================

  function automatic void check_complete();
    if (from_pins && requested != total) begin
      tb_error($sformatf("%0d channel words requested in a complete session, expected %0d", requested,
                         total));
    end
  endfunction

endmodule
