// ============================================================================
// tb_amb_tdr.sv : test-data register port unit testbench
// ============================================================================

module tb_amb_tdr
  import amb_pkg::*;
#(
    parameter int unsigned TCK_DIV = 8,
    parameter int unsigned SCANS   = 600
);

  // ==========================================================================
  // Timing
  // ==========================================================================

  // Times in ps, the clock rises at CLK_PS/2 + k*CLK_PS
  localparam int unsigned CLK_PS = 3200;
  localparam int unsigned HALF_PS = TCK_DIV / 2 * CLK_PS;
  localparam int unsigned HIGH_CYCLES = TCK_DIV / 2;
  localparam int unsigned TCO_PS = 300;
  localparam int unsigned SETUP_PS = 2 * CLK_PS;
  localparam int unsigned HOLD_PS = CLK_PS;

  // Register layout
  localparam int unsigned TDR_BITS = 50;
  localparam int unsigned ERROR_BIT = 49;
  localparam int unsigned WRITE_BIT = 48;
  localparam int unsigned ADDR_LSB = 32;

  // Responses arrive well before the next Capture-DR except in the busy cases
  localparam int unsigned FAST_LATENCY = TCK_DIV;
  localparam int unsigned SLOW_LATENCY = 100 * TCK_DIV;

  // Latencies that end a command near the next Capture-DR when Update-DR
  // leads straight to Select-DR-Scan
  localparam int unsigned EDGE_LATENCY_MIN = 2 * TCK_DIV - 4;
  localparam int unsigned EDGE_LATENCY_MAX = 2 * TCK_DIV + TCK_DIV / 2 + 2;
  localparam int unsigned ERROR_LIMIT = 20;

  typedef logic [TDR_BITS-1:0] word_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic     clk;
  logic     rst_n;
  logic     tck;
  logic     tdi;
  logic     select;
  logic     capture_dr;
  logic     shift_dr;
  logic     update_dr;
  logic     tap_reset;
  logic     tdo;
  bus_req_t bus_req;
  bus_rsp_t bus_rsp;

  amb_tdr u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tck_i       (tck),
      .tdi_i       (tdi),
      .tdr_select_i(select),
      .capture_dr_i(capture_dr),
      .shift_dr_i  (shift_dr),
      .update_dr_i (update_dr),
      .tap_reset_i (tap_reset),
      .tdo_o       (tdo),
      .bus_req_o   (bus_req),
      .bus_rsp_i   (bus_rsp)
  );

  `include "amb_unit_check.svh"

  // ==========================================================================
  // Checking state
  // ==========================================================================

  typedef enum int {
    COV_CAPTURE,
    COV_BITS,
    COV_WRITE,
    COV_READ,
    COV_BUS_ERROR,
    COV_PAUSE,
    COV_DIRECT_UPDATE,
    COV_UNSELECTED,
    COV_RESET_SHIFT,
    COV_RESET_PAUSE,
    COV_RESET_BUSY,
    COV_TAP_RESET_SHIFT,
    COV_TLR,
    COV_TLR_BUSY,
    COV_BUSY_CAPTURE,
    COV_EDGE_CAPTURE,
    COV_OVERRUN,
    COV_NO_ACCESS_UPDATE,
    COV_SLOW_TCK,
    COV_MEET_ISSUED,
    COV_MEET_AT_DONE,
    COV_MEET_IN_FLIGHT,
    COV_COUNT
  } cover_e;

  int unsigned covered           [COV_COUNT];

  // Reference model of the register
  word_t       ref_last;
  word_t       model_sr;
  word_t       expected_capture;
  word_t       other_capture;
  word_t       other_sr;
  bit          main_match;
  bit          other_match;
  bit          mismatch_reported;
  bit          expect_either;
  bit          ref_seen;
  bit          model_known;
  bit          ref_discard;
  bit          expect_busy;

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
  } command_t;

  command_t    expected[$];
  int unsigned requests = 0;
  int unsigned requests_expected = 0;

  // ==========================================================================
  // Bus responder
  // ==========================================================================

  // Follows the register block: a request is taken when it is idle, done is a
  // one-cycle pulse with error and rdata, and a valid still high in the cycle
  // after done would be taken as a new request.
  typedef enum int {
    RESP_IDLE,
    RESP_WAIT,
    RESP_DONE
  } resp_state_e;

  resp_state_e        resp_state;
  bus_req_t           resp_held;
  bit                 resp_error;
  bit          [31:0] resp_rdata;
  int unsigned        resp_count;
  int unsigned        latency_max;
  int unsigned        latency_min;

  function automatic bit ref_pending();
    return resp_state != RESP_IDLE || expected.size() != 0;
  endfunction

  // A command whose done pulse is still to come
  function automatic bit ref_in_flight();
    return resp_state == RESP_WAIT || expected.size() != 0;
  endfunction

  // Synchronized TCK in clk_i cycles, two flops and an edge detector
  longint unsigned cycle = 0;
  bit              tck_sync_1;
  bit              tck_sync_2;
  bit              tck_sync_3;
  bit              sync_rise;
  bit              sync_fall;

  // Update-DR meeting the completion of the command before it. The response
  // is held until the release cycle, and the update is modelled in the cycle
  // in which its synchronized falling edge is seen.
  bit              meet_active = 1'b0;
  bit              meet_armed = 1'b0;
  int              meet_offset;
  longint unsigned meet_release;
  longint unsigned meet_done;
  longint unsigned meet_update;
  bit              meet_dropped;

  always @(posedge clk or negedge rst_n) begin
    command_t command;
    if (!rst_n) begin
      bus_rsp <= '0;
      resp_state = RESP_IDLE;
      resp_count = 0;
    end else begin
      cycle++;
      tck_sync_3 = tck_sync_2;
      tck_sync_2 = tck_sync_1;
      tck_sync_1 = tck;
      sync_rise  = tck_sync_2 && !tck_sync_3;
      sync_fall  = !tck_sync_2 && tck_sync_3;
      if (meet_active && meet_armed && meet_release == 0 && sync_rise &&
          tap_state == UPDATE_DR) begin
        meet_release = cycle + longint'(HIGH_CYCLES) + longint'(meet_offset);
      end

      // Error and read data carry noise outside done
      bus_rsp.done  <= 1'b0;
      bus_rsp.error <= 1'($urandom);
      bus_rsp.rdata <= $urandom;

      unique case (resp_state)
        RESP_IDLE: begin
          if (bus_req.valid) begin
            requests++;
            resp_held  = bus_req;
            resp_error = ($urandom_range(0, 3) == 0);
            resp_rdata = $urandom;
            resp_count = $urandom_range(latency_min, latency_max);
            resp_state = RESP_WAIT;
            if (expected.size() == 0) begin
              fail($sformatf("unexpected request write %0d addr %h", bus_req.write, bus_req.addr));
            end else begin
              command = expected.pop_front();
              if (bus_req.write !== command.write || bus_req.addr !== command.addr ||
                  bus_req.wdata !== command.data) begin
                fail($sformatf(
                     "request write %0d addr %h data %h, expected %0d %h %h",
                     bus_req.write,
                     bus_req.addr,
                     bus_req.wdata,
                     command.write,
                     command.addr,
                     command.data
                     ));
              end
            end
          end
        end

        RESP_WAIT: begin
          if (bus_req !== resp_held) fail("request changed or dropped before done");
          if (meet_armed ? cycle == meet_release : resp_count <= 1) begin
            if (meet_armed) begin
              meet_armed = 1'b0;
              meet_done  = cycle;
            end
            bus_rsp.done  <= 1'b1;
            bus_rsp.error <= resp_error;
            bus_rsp.rdata <= resp_rdata;
            if (resp_error) covered[COV_BUS_ERROR]++;
            if (resp_held.write) covered[COV_WRITE]++;
            else covered[COV_READ]++;

            // A response to a dropped or reset command leaves the result alone
            if (ref_discard) begin
              ref_discard = 1'b0;
            end else begin
              ref_last[ERROR_BIT] = resp_error;
              ref_last[31:0]      = (resp_held.write || resp_error) ? '0 : resp_rdata;
            end
            resp_state = RESP_DONE;
          end else begin
            resp_count--;
          end
        end

        RESP_DONE: begin
          if (bus_req !== resp_held) fail("request dropped in the done cycle");
          resp_state = RESP_IDLE;
        end

        default: resp_state = RESP_IDLE;
      endcase

      // Update-DR of the meeting, after this cycle's response
      if (meet_active && sync_fall && tap_state == UPDATE_DR && select && ref_seen) begin
        meet_update  = cycle;
        meet_dropped = ref_pending();
        model_update(ref_pending(), ref_in_flight());
        meet_active = 1'b0;
      end
    end
  end

  // ==========================================================================
  // TAP controller model
  // ==========================================================================

  typedef enum int {
    TLR,
    RTI,
    SEL_DR,
    CAPTURE_DR,
    SHIFT_DR,
    EXIT1_DR,
    PAUSE_DR,
    EXIT2_DR,
    UPDATE_DR,
    SEL_IR,
    CAPTURE_IR,
    SHIFT_IR,
    EXIT1_IR,
    PAUSE_IR,
    EXIT2_IR,
    UPDATE_IR
  } tap_state_e;

  tap_state_e  tap_state;
  bit          force_tap_reset;
  bit          next_select;
  int unsigned timing_mode;

  assign capture_dr = tap_state == CAPTURE_DR;
  assign shift_dr   = tap_state == SHIFT_DR;
  assign update_dr  = tap_state == UPDATE_DR;
  assign tap_reset  = tap_state == TLR || force_tap_reset;

  function automatic tap_state_e tap_next(tap_state_e state, bit tms);
    unique case (state)
      TLR:        return tms ? TLR : RTI;
      RTI:        return tms ? SEL_DR : RTI;
      SEL_DR:     return tms ? SEL_IR : CAPTURE_DR;
      CAPTURE_DR: return tms ? EXIT1_DR : SHIFT_DR;
      SHIFT_DR:   return tms ? EXIT1_DR : SHIFT_DR;
      EXIT1_DR:   return tms ? UPDATE_DR : PAUSE_DR;
      PAUSE_DR:   return tms ? EXIT2_DR : PAUSE_DR;
      EXIT2_DR:   return tms ? UPDATE_DR : SHIFT_DR;
      UPDATE_DR:  return tms ? SEL_DR : RTI;
      SEL_IR:     return tms ? TLR : CAPTURE_IR;
      CAPTURE_IR: return tms ? EXIT1_IR : SHIFT_IR;
      SHIFT_IR:   return tms ? EXIT1_IR : SHIFT_IR;
      EXIT1_IR:   return tms ? UPDATE_IR : PAUSE_IR;
      PAUSE_IR:   return tms ? EXIT2_IR : PAUSE_IR;
      EXIT2_IR:   return tms ? UPDATE_IR : SHIFT_IR;
      UPDATE_IR:  return tms ? SEL_DR : RTI;
      default:    return TLR;
    endcase
  endfunction

  // Keeps every TAP pin change off the clock's rising edge
  task automatic settle();
    if (($time % longint'(CLK_PS)) == longint'(CLK_PS) / 2) #1;
  endtask

  function automatic int unsigned half_period();
    unique case (timing_mode)
      0: return HALF_PS;
      1: return HALF_PS + $urandom_range(0, 2 * CLK_PS);
      default: return HALF_PS * $urandom_range(1, 4) + $urandom_range(0, CLK_PS);
    endcase
  endfunction

  // ==========================================================================
  // Reference events
  // ==========================================================================

  function automatic void reset_ref();
    ref_seen    = 1'b0;
    model_known = 1'b0;
    model_sr    = '0;
    ref_last    = '0;
    ref_discard = 1'b0;
    expected.delete();
  endfunction

  function automatic void tap_reset_ref();
    if (ref_in_flight()) ref_discard = 1'b1;
    ref_seen    = 1'b0;
    model_known = 1'b0;
    model_sr    = '0;
    ref_last    = '0;
  endfunction

  // The register acts on the state held before the rising edge. The other
  // word is the one that a response landing at Capture-DR may give.
  function automatic void on_rise();
    if (select && tap_state == CAPTURE_DR) begin
      model_sr          = expected_capture;
      other_sr          = other_capture;
      main_match        = 1'b1;
      other_match       = 1'b1;
      mismatch_reported = 1'b0;
    end else if (select && tap_state == SHIFT_DR) begin
      model_sr = {tdi, model_sr[TDR_BITS-1:1]};
      other_sr = {tdi, other_sr[TDR_BITS-1:1]};
    end
  endfunction

  // TDO setup and hold around the TAP's falling-edge sample
  longint unsigned last_tdo_change = 0;
  longint unsigned last_sample = 0;
  bit              hold_armed = 1'b0;

  always @(tdo) begin
    if (hold_armed && $time - last_sample < longint'(HOLD_PS)) begin
      fail($sformatf("tdo changed %0d ps after the TAP sample", $time - last_sample));
    end
    last_tdo_change = $time;
  end

  // A command that meets one still in progress is recorded with the error
  // flag, and only a response still to come is discarded
  function automatic void model_update(bit in_progress, bit in_flight);
    command_t command;
    command.write          = model_sr[WRITE_BIT];
    command.addr           = model_sr[ADDR_LSB+:16];
    command.data           = model_sr[31:0];
    ref_last               = '0;
    ref_last[WRITE_BIT]    = command.write;
    ref_last[ADDR_LSB+:16] = command.addr;
    if (in_progress) begin
      ref_last[ERROR_BIT] = 1'b1;
      if (in_flight) ref_discard = 1'b1;
      covered[COV_OVERRUN]++;
    end else begin
      expected.push_back(command);
      requests_expected++;
    end
  endfunction

  function automatic void on_fall();
    unique case (tap_state)
      CAPTURE_DR: begin
        if (select) begin
          if (ref_pending() != expect_busy && !expect_either) begin
            fail($sformatf("command %s at Capture-DR", expect_busy ? "finished" : "still running"));
          end
          expected_capture = ref_last;
          other_capture    = ref_last;
          if (ref_pending()) begin
            expected_capture[ERROR_BIT] = 1'b1;
            expected_capture[31:0]      = '0;
            if (expect_either) begin
              other_capture[ERROR_BIT] = resp_error;
              other_capture[31:0]      = (resp_held.write || resp_error) ? '0 : resp_rdata;
              covered[COV_EDGE_CAPTURE]++;
            end else begin
              other_capture = expected_capture;
              covered[COV_BUSY_CAPTURE]++;
            end
          end
          ref_seen    = 1'b1;
          model_known = 1'b1;
          covered[COV_CAPTURE]++;
        end
      end

      SHIFT_DR: begin
        if (select && model_known) begin
          main_match  = main_match && tdo === model_sr[0];
          other_match = other_match && tdo === other_sr[0];
          if (!main_match && !other_match && !mismatch_reported) begin
            fail($sformatf("tdo %b, expected %b", tdo, model_sr[0]));
            mismatch_reported = 1'b1;
          end
          if ($time - last_tdo_change < longint'(SETUP_PS)) begin
            fail($sformatf("tdo changed %0d ps before the TAP sample", $time - last_tdo_change));
          end
          last_sample = $time;
          hold_armed  = 1'b1;
          covered[COV_BITS]++;
        end
      end

      UPDATE_DR: begin
        if (select && ref_seen && !meet_active) begin
          model_update(ref_pending(), ref_in_flight());
        end else if (select && !meet_active) begin
          covered[COV_NO_ACCESS_UPDATE]++;
        end
      end

      UPDATE_IR: select = next_select;

      TLR: tap_reset_ref();

      default: ;
    endcase
  endfunction

  // ==========================================================================
  // TAP driver
  // ==========================================================================

  // One TCK period: TMS and TDI set after the last falling edge, the state
  // moves after the rising edge, TDO is sampled at the falling edge. A single
  // process drives TCK, so the scenarios below only hand it the next step.
  bit step_request;
  bit step_tms;
  bit step_tdi;

  task automatic clock(bit tms, bit tdi_bit = 1'b0);
    step_tms     = tms;
    step_tdi     = tdi_bit;
    step_request = 1'b1;
    wait (!step_request);
  endtask

  initial begin
    tap_state_e next;
    forever begin
      wait (step_request);
      settle();
      tdi = step_tdi;
      #(half_period());
      settle();
      tck = 1'b1;
      on_rise();
      next = tap_next(tap_state, step_tms);
      #(TCO_PS);
      settle();
      tap_state = next;
      if (tap_state == TLR) select = 1'b0;
      #(half_period() - TCO_PS);
      settle();
      tck = 1'b0;
      on_fall();
      #(TCO_PS);
      step_request = 1'b0;
    end
  end

  task automatic idle_clocks(int unsigned count);
    repeat (count) clock(1'b0);
  endtask

  // Asynchronous assertion over at least one clock edge, release on a falling
  // clock edge
  task automatic pulse_reset(int unsigned cycles);
    fork
      begin
        #($urandom_range(1, CLK_PS - 1));
        settle();
        rst_n = 1'b0;
        hold_armed = 1'b0;
        reset_ref();
        @(posedge clk);
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
      end
    join_none
  endtask

  task automatic pulse_tap_reset(int unsigned cycles);
    fork
      begin
        #($urandom_range(1, CLK_PS - 1));
        settle();
        force_tap_reset = 1'b1;
        hold_armed = 1'b0;
        tap_reset_ref();
        repeat (cycles) @(posedge clk);
        #($urandom_range(1, CLK_PS - 1));
        settle();
        force_tap_reset = 1'b0;
      end
    join_none
  endtask

  // Instruction scan that selects or deselects this register
  task automatic ir_scan(bit selected);
    next_select = selected;
    clock(1'b1);
    clock(1'b1);
    clock(1'b0);
    clock(1'b0);
    repeat (4) clock(1'b0, 1'($urandom));
    clock(1'b1, 1'($urandom));
    clock(1'b1);
    clock(1'b0);
  endtask

  typedef enum int {
    DISTURB_NONE,
    DISTURB_RESET_SHIFT,
    DISTURB_RESET_PAUSE,
    DISTURB_TAP_RESET_SHIFT
  } disturb_e;

  // Data-register scan from Run-Test/Idle or Update-DR, ending in Update-DR.
  // The last 50 bits shifted form the command.
  task automatic dr_scan(word_t command, int unsigned length, int pause_at, disturb_e disturb,
                         int unsigned disturb_at);
    bit pause;
    bit last;
    bit bit_in;
    clock(1'b1);
    clock(1'b0);
    clock(1'b0);
    for (int unsigned i = 0; i < length; i++) begin
      if (i + TDR_BITS >= length) bit_in = command[i+TDR_BITS-length];
      else bit_in = 1'($urandom);
      if (disturb == DISTURB_RESET_SHIFT && i == disturb_at) begin
        pulse_reset($urandom_range(1, 3 * TCK_DIV));
        covered[COV_RESET_SHIFT]++;
      end
      if (disturb == DISTURB_TAP_RESET_SHIFT && i == disturb_at) begin
        pulse_tap_reset($urandom_range(2, 3 * TCK_DIV));
        covered[COV_TAP_RESET_SHIFT]++;
      end
      last  = i + 1 == length;
      pause = int'(i) == pause_at;
      clock(last || pause, bit_in);
      if (pause) begin
        covered[COV_PAUSE]++;
        clock(1'b0);
        if (disturb == DISTURB_RESET_PAUSE) begin
          pulse_reset($urandom_range(1, 3 * TCK_DIV));
          covered[COV_RESET_PAUSE]++;
        end
        idle_clocks($urandom_range(1, 5));
        wait (rst_n && !force_tap_reset);
        clock(1'b1);
        if (last) clock(1'b1);
        else clock(1'b0);
      end
    end
    if (length == 0 || pause_at != int'(length) - 1) begin
      wait (rst_n && !force_tap_reset);
      clock(1'b1);
    end
  endtask

  function automatic word_t random_command();
    word_t command;
    command               = word_t'({$urandom, $urandom});
    command[ERROR_BIT]    = 1'($urandom);
    command[ADDR_LSB+:16] = 16'($urandom);
    return command;
  endfunction

  task automatic leave_update();
    if ($urandom_range(0, 1) == 0) begin
      clock(1'b0);
      idle_clocks($urandom_range(0, 3));
      if ($urandom_range(0, 3) == 0) begin
        #($urandom_range(1, 2 * TCK_DIV * CLK_PS));
      end
    end else begin
      covered[COV_DIRECT_UPDATE]++;
    end
  endtask

  // Goes from Update-DR to Run-Test/Idle and waits until the bus is quiet
  task automatic drain();
    if (tap_state == UPDATE_DR) clock(1'b0);
    while (ref_pending()) idle_clocks(1);
    idle_clocks(2);
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  task automatic normal_scan();
    int unsigned length;
    int          pause_at;
    length   = TDR_BITS;
    pause_at = -1;
    if ($urandom_range(0, 7) == 0) length = $urandom_range(1, 2 * TDR_BITS);
    if ($urandom_range(0, 4) == 0) pause_at = $urandom_range(0, length - 1);
    dr_scan(random_command(), length, pause_at, DISTURB_NONE, 0);
    leave_update();
  endtask

  task automatic disturbed_scan(disturb_e disturb);
    dr_scan(random_command(), TDR_BITS, (disturb == DISTURB_RESET_PAUSE) ? 25 : -1, disturb,
            $urandom_range(2, 30));
    drain();
  endtask

  task automatic unselected_scan();
    drain();
    ir_scan(1'b0);
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    covered[COV_UNSELECTED]++;
    clock(1'b0);
    ir_scan(1'b1);
  endtask

  // Test-Logic-Reset through TMS, then reselect
  task automatic tlr_sequence();
    drain();
    repeat (5) clock(1'b1);
    covered[COV_TLR]++;
    clock(1'b0);
    ir_scan(1'b1);
  endtask

  // A slow command is captured as busy, and the next Update-DR is dropped
  task automatic busy_sequence();
    drain();
    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    expect_busy = 1'b1;
    unique case ($urandom_range(
        0, 2
    ))
      0: begin
        dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
        clock(1'b0);
      end
      1: begin
        clock(1'b0);
        repeat (5) clock(1'b1);
        covered[COV_TLR_BUSY]++;
        clock(1'b0);
        ir_scan(1'b1);
      end
      default: begin
        clock(1'b0);
        idle_clocks(2);
        pulse_reset($urandom_range(1, 3 * TCK_DIV));
        covered[COV_RESET_BUSY]++;
        idle_clocks(2);
        wait (rst_n);
      end
    endcase
    expect_busy = 1'b0;
    while (ref_pending()) idle_clocks(1);
    latency_min = 1;
    latency_max = FAST_LATENCY;
    idle_clocks(1);
  endtask

  // A read ends close to the next capture, which must then show exactly one
  // of the two words
  task automatic edge_sequence();
    word_t command;
    drain();
    timing_mode = 0;
    latency_min = EDGE_LATENCY_MIN;
    latency_max = EDGE_LATENCY_MAX;
    command = random_command();
    command[WRITE_BIT] = 1'b0;
    dr_scan(command, TDR_BITS, -1, DISTURB_NONE, 0);
    expect_either = 1'b1;
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    expect_either = 1'b0;
    drain();
    latency_min = 1;
    latency_max = FAST_LATENCY;
  endtask

  // The second Update-DR is seen OFFSET cycles before the first command's
  // done pulse (negative) or after it. The command still in progress when the
  // update is seen is the one whose request is held in that cycle, so the
  // second command is dropped and reported from offset 0 on, and performed
  // before it. The scan that follows captures the outcome.
  task automatic meet_sequence(int offset);
    int unsigned requests_before;
    drain();
    timing_mode  = 0;
    meet_offset  = offset;
    meet_release = 0;
    meet_armed   = 1'b1;
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    while (resp_state != RESP_WAIT) @(posedge clk);
    requests_before = requests_expected;

    meet_active = 1'b1;
    expect_busy = 1'b1;
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    expect_busy = 1'b0;
    while (meet_active || meet_armed) @(posedge clk);

    if (meet_armed || meet_done != meet_update + longint'(offset)) begin
      fail($sformatf("meeting at offset %0d: done in cycle %0d, update seen in cycle %0d", offset,
                     meet_done, meet_update));
    end
    if (meet_dropped != (offset >= 0)) begin
      fail($sformatf("meeting at offset %0d modelled as %s", offset,
                     meet_dropped ? "dropped" : "performed"));
    end
    if (requests_expected != requests_before + (meet_dropped ? 0 : 1)) begin
      fail($sformatf("meeting at offset %0d: %0d requests expected after it, %0d before",
                     offset, requests_expected, requests_before));
    end
    if (offset < 0) covered[COV_MEET_ISSUED]++;
    else if (offset == 0) covered[COV_MEET_AT_DONE]++;
    else covered[COV_MEET_IN_FLIGHT]++;

    clock(1'b0);
    dr_scan(random_command(), TDR_BITS, -1, DISTURB_NONE, 0);
    drain();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned pick;
    cover_e      kind;
    bit          missing;

    rst_n           = 1'b0;
    tck             = 1'b0;
    tdi             = 1'b0;
    force_tap_reset = 1'b0;
    expect_busy     = 1'b0;
    expect_either   = 1'b0;
    timing_mode     = 0;
    latency_min     = 1;
    latency_max     = FAST_LATENCY;
    for (int c = 0; c < COV_COUNT; c++) covered[c] = 0;
    reset_ref();

    // The block leaves reset while the TAP is shifting, so the Update-DR that
    // ends this scan has no capture behind it
    select    = 1'b1;
    tap_state = SHIFT_DR;
    #($urandom_range(1, 4 * CLK_PS));
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 20; i++) clock(1'b0, 1'($urandom));
    clock(1'b1, 1'b1);
    clock(1'b1);
    drain();

    // Directed write and read
    dr_scan({1'b0, 1'b1, 16'h0028, 32'h0000_000F}, TDR_BITS, -1, DISTURB_NONE, 0);
    clock(1'b0);
    dr_scan({1'b0, 1'b0, 16'h0028, 32'h0}, TDR_BITS, -1, DISTURB_NONE, 0);
    clock(1'b0);
    dr_scan({1'b0, 1'b0, 16'h0000, 32'h0}, TDR_BITS, -1, DISTURB_NONE, 0);
    drain();

    // Update-DR swept across the completion of the command before it
    for (int offset = -3; offset <= 3; offset++) meet_sequence(offset);

    for (int unsigned scan = 0; scan < SCANS; scan++) begin
      pick = $urandom_range(0, 99);
      timing_mode = ($urandom_range(0, 9) < 6) ? 0 : $urandom_range(1, 2);
      if (timing_mode == 2) covered[COV_SLOW_TCK]++;

      // Random phase between TCK and the clock
      if (tap_state == RTI) #($urandom_range(1, 3 * CLK_PS));

      if (pick < 70) normal_scan();
      else if (pick < 75) disturbed_scan(DISTURB_RESET_SHIFT);
      else if (pick < 79) disturbed_scan(DISTURB_RESET_PAUSE);
      else if (pick < 84) disturbed_scan(DISTURB_TAP_RESET_SHIFT);
      else if (pick < 88) unselected_scan();
      else if (pick < 91) tlr_sequence();
      else if (pick < 95) edge_sequence();
      else begin
        timing_mode = $urandom_range(0, 1);
        busy_sequence();
      end
    end
    drain();

    missing = 1'b0;
    for (int c = 0; c < COV_COUNT; c++) begin
      kind = cover_e'(c);
      if (case_missing(kind.name(), 22, covered[c])) missing = 1'b1;
    end
    if (requests != requests_expected) begin
      fail($sformatf("%0d requests, %0d expected", requests, requests_expected));
    end
    $display("TCK = clk/%0d, scans %0d, requests %0d, errors %0d", TCK_DIV, SCANS, requests,
             errors);
    finish_unit("tb_amb_tdr", missing);
  end

  // Watchdog
  initial begin
    watchdog("tb_amb_tdr", longint'(SCANS) * longint'(400 * TCK_DIV * CLK_PS) +
                           longint'(40_000 * TCK_DIV * CLK_PS));
  end

endmodule
