// ============================================================================
// tb_amb_ijtag.sv : 1687 client unit testbench
// ============================================================================

module tb_amb_ijtag
  import amb_pkg::*;
#(
    parameter int unsigned TCK_HIGH   = 2,
    parameter int unsigned TCK_LOW    = 2,
    parameter int unsigned AFTER_BITS = 2,
    parameter int unsigned SCANS      = 400
);

  // ==========================================================================
  // Timing
  // ==========================================================================

  // Times in ps, the clock rises at CLK_PS/2 + k*CLK_PS
  localparam int unsigned CLK_PS = 3200;
  localparam int unsigned HIGH_PS = TCK_HIGH * CLK_PS;
  localparam int unsigned LOW_PS = TCK_LOW * CLK_PS;
  localparam int unsigned PERIOD_CYCLES = TCK_HIGH + TCK_LOW;

  // Network flops switch TCO_PS after their TCK edge and need SETUP_PS ahead
  // of it. The client sees each TCK edge up to WINDOW_PS late, which stands
  // for an edge resolved late inside its first flop's sampling window.
  localparam int unsigned TCO_PS = 300;
  localparam int unsigned SETUP_PS = 400;
  localparam int unsigned WINDOW_PS = 200;

  // Segment layout
  localparam int unsigned BEFORE_BITS = 3;
  localparam int unsigned STATUS_BITS = 32;
  localparam int unsigned COMMAND_BITS = 50;
  localparam int unsigned OPEN_BITS = 1 + STATUS_BITS + COMMAND_BITS;
  localparam int unsigned ERROR_BIT = 49;
  localparam int unsigned WRITE_BIT = 48;
  localparam int unsigned ADDR_LSB = 32;
  localparam logic [BEFORE_BITS-1:0] BEFORE_CAPTURE = 3'b101;
  localparam int unsigned AFTER_W = (AFTER_BITS > 0) ? AFTER_BITS : 1;
  localparam logic [AFTER_W-1:0] AFTER_CAPTURE = '1;

  // Responses land well before the next capture except in the busy cases
  localparam int unsigned FAST_LATENCY = PERIOD_CYCLES;
  localparam int unsigned SLOW_LATENCY = 200 * PERIOD_CYCLES;
  localparam int unsigned ERROR_LIMIT = 20;

  typedef logic [COMMAND_BITS-1:0] command_word_t;
  typedef logic [STATUS_BITS-1:0] status_word_t;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic     clk;
  logic     rst_n;
  logic     tck;
  logic     tck_client;
  logic     select;
  logic     client_select;
  logic     capture_en;
  logic     shift_en;
  logic     update_en;
  logic     client_reset_n;
  logic     before_so;
  logic     client_so;
  status_t  status;
  bus_req_t bus_req;
  bus_rsp_t bus_rsp;

  amb_ijtag u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .tck_i       (tck_client),
      .reset_ni    (client_reset_n),
      .select_i    (client_select),
      .capture_en_i(capture_en),
      .shift_en_i  (shift_en),
      .update_en_i (update_en),
      .si_i        (before_so),
      .so_o        (client_so),
      .status_i    (status),
      .bus_req_o   (bus_req),
      .bus_rsp_i   (bus_rsp)
  );

  `include "amb_unit_check.svh"

  // ==========================================================================
  // Checking state
  // ==========================================================================

  typedef enum int {
    COV_SCAN_CLOSED,
    COV_SCAN_OPEN,
    COV_SIB_OPEN,
    COV_SIB_CLOSE,
    COV_SIB_REOPEN,
    COV_CLOSE_WITH_COMMAND,
    COV_WRITE,
    COV_READ,
    COV_BUS_ERROR,
    COV_NO_SHIFT,
    COV_PAUSE,
    COV_DIRECT_UPDATE,
    COV_SHORT_SCAN,
    COV_LONG_SCAN,
    COV_UNSELECTED,
    COV_NO_CAPTURE_UPDATE,
    COV_NO_SHIFT_UPDATE,
    COV_DESELECTED_UPDATE,
    COV_PARENT_CLOSE,
    COV_PARENT_REOPEN,
    COV_RESET_SHIFT,
    COV_RESET_BUSY,
    COV_CLIENT_RESET_SHIFT,
    COV_CLIENT_RESET_BUSY,
    COV_TLR,
    COV_BUSY_CAPTURE,
    COV_EDGE_CAPTURE,
    COV_OVERRUN,
    COV_STATUS,
    COV_AT_LIMIT,
    COV_SLOW_TCK,
    COV_MEET_ISSUED,
    COV_MEET_AT_DONE,
    COV_MEET_IN_FLIGHT,
    COV_COUNT
  } cover_e;

  int unsigned covered[COV_COUNT];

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

  typedef struct {
    bit        write;
    bit [15:0] addr;
    bit [31:0] data;
  } command_t;

  command_t           expected    [$];
  int unsigned        requests = 0;
  int unsigned        requests_expected = 0;

  resp_state_e        resp_state;
  bus_req_t           resp_held;
  bit                 resp_error;
  bit          [31:0] resp_rdata;
  int unsigned        resp_count;
  longint unsigned    resp_done_at;
  int unsigned        latency_max;
  int unsigned        latency_min;

  // Reference state of the client that the responder updates
  command_word_t      ref_last;
  bit                 ref_discard;

  function automatic bit ref_pending();
    return resp_state != RESP_IDLE || expected.size() != 0;
  endfunction

  // A command whose done pulse is still to come
  function automatic bit ref_in_flight();
    return resp_state == RESP_WAIT || expected.size() != 0;
  endfunction

  // Client TCK after two synchronizer flops and an edge detector, in clk_i
  // cycles
  longint unsigned cycle = 0;
  bit              tck_sync_1;
  bit              tck_sync_2;
  bit              tck_sync_3;
  bit              sync_rise;
  bit              sync_fall;

  // Update meeting the completion of the command before it. The response is
  // held until the release cycle, and the command of the update is modelled
  // in the cycle in which the client sees its falling edge.
  bit              meet_active = 1'b0;
  bit              meet_armed = 1'b0;
  bit              meet_waiting = 1'b0;
  command_t        meet_command;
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
      tck_sync_1 = tck_client;
      sync_rise  = tck_sync_2 && !tck_sync_3;
      sync_fall  = !tck_sync_2 && tck_sync_3;
      if (meet_active && meet_armed && meet_release == 0 && sync_rise &&
          tap_state == UPDATE_DR) begin
        meet_release = cycle + longint'(TCK_HIGH) + longint'(meet_offset);
      end

      // Error and read data carry noise outside done
      bus_rsp.done  <= 1'b0;
      bus_rsp.error <= 1'($urandom);
      bus_rsp.rdata <= $urandom;

      unique case (resp_state)
        RESP_IDLE: begin
          if (bus_req.valid) begin
            requests++;
            resp_held    = bus_req;
            resp_error   = ($urandom_range(0, 3) == 0);
            resp_rdata   = $urandom;
            resp_count   = $urandom_range(latency_min, latency_max);
            resp_done_at = meet_armed ? '1 : $time + longint'(resp_count) * CLK_PS;
            resp_state   = RESP_WAIT;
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
          if (meet_armed ? cycle >= meet_release && meet_release != 0 : resp_count <= 1) begin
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

      // Update of the meeting, after this cycle's response
      if (meet_waiting && sync_fall) begin
        meet_update  = cycle;
        meet_dropped = ref_pending();
        model_command(meet_command, ref_pending(), ref_in_flight());
        meet_waiting = 1'b0;
        meet_active  = 1'b0;
      end
    end
  end

  // ==========================================================================
  // Status source
  // ==========================================================================

  // The status changes only between scans, so every capture sees one value
  status_word_t status_expected;

  function automatic void randomize_status();
    status_word_t image;
    status                  = '0;
    status.busy             = 1'($urandom);
    status.done             = 1'($urandom);
    status.result           = result_e'($urandom_range(0, 3));
    status.source           = source_e'($urandom_range(0, 4));
    status.halted           = 1'($urandom);
    status.paused           = 1'($urandom);
    status.error            = 1'($urandom);
    status.fail_valid       = 1'($urandom);
    status.fail_interval    = 8'($urandom);
    status.pattern          = 24'($urandom);
    status.interval         = 8'($urandom);
    status.stalls           = 16'($urandom);
    status.irq_status       = IRQS'($urandom);
    status.err_count        = 4'($urandom_range(0, 8));
    status.err_overflow     = 1'($urandom);
    for (int e = 0; e < ERR_DEPTH; e++) status.err_log[e] = $urandom;

    // Bits as listed in the specification's status image table
    image                   = '0;
    image[0]                = status.busy;
    image[1]                = status.done;
    image[2]                = status.result == RESULT_PASS;
    image[3]                = status.result == RESULT_FAIL;
    image[4]                = status.error;
    image[6:5]              = status.result;
    image[7]                = status.fail_valid;
    image[15:8]             = status.fail_interval;
    image[19:16]            = status.err_count;
    image[20]               = status.err_overflow;
    image[21]               = status.halted;
    image[22]               = status.paused;
    image[31:24]            = (status.err_count == 0) ? 8'h00 : status.err_log[0][7:0];
    status_expected         = image;
  endfunction

  // ==========================================================================
  // Network
  // ==========================================================================

  // A plain rising-edge segment before the client and another after it, then
  // the TAP's falling-edge TDO flop. With AFTER_BITS = 0 the TDO flop samples
  // the client directly.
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

  tap_state_e                   tap_state;
  bit                           force_client_reset;
  bit                           next_select;
  bit                           tdi;
  logic       [BEFORE_BITS-1:0] before_q;
  logic       [    AFTER_W-1:0] after_q;
  logic                         tdo_q;

  // Parent SIB of the client. Its own cell is left out of the path, and the
  // test sets the bit its update stage takes. The update stage changes with
  // the client's falling TCK edge, so select falls at the edge that updates.
  bit parent_open;
  bit parent_open_client;
  bit parent_next;
  bit parent_pending;
  bit model_select;

  assign client_select  = select && parent_open_client;
  assign model_select   = select && parent_open;
  assign capture_en     = tap_state == CAPTURE_DR;
  assign shift_en       = tap_state == SHIFT_DR;
  assign update_en      = tap_state == UPDATE_DR;
  assign client_reset_n = !(tap_state == TLR || force_client_reset);

  function automatic logic [AFTER_W-1:0] after_shift(logic [AFTER_W-1:0] cells, logic bit_in);
    return (cells >> 1) | (AFTER_W'(bit_in) << (AFTER_W - 1));
  endfunction

  always @(posedge tck) begin
    if (select && capture_en) begin
      before_q <= #(TCO_PS) BEFORE_CAPTURE;
      after_q  <= #(TCO_PS) AFTER_CAPTURE;
    end else if (select && shift_en) begin
      before_q <= #(TCO_PS) {tdi, before_q[BEFORE_BITS-1:1]};
      if (AFTER_BITS > 0) after_q <= #(TCO_PS) after_shift(after_q, client_so);
    end
  end

  assign before_so = before_q[0];

  always @(negedge tck) tdo_q <= (AFTER_BITS > 0) ? after_q[0] : client_so;

  // Each client TCK edge lags by a random part of the sampling window and
  // never lands on a clock edge
  always @(tck) begin
    automatic logic level = tck;
    automatic int unsigned lag = $urandom_range(1, WINDOW_PS);
    if ((($time + longint'(lag)) % longint'(CLK_PS)) == longint'(CLK_PS) / 2) lag++;
    fork
      begin
        #(lag);
        tck_client = level;
        if (!level && parent_pending) begin
          parent_open_client = parent_next;
          parent_pending     = 1'b0;
        end
      end
    join_none
  end

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // Whole scan path from TDI to TDO, client in the middle. The second copy
  // differs only when a response lands close to a capture, where either
  // command word is allowed.
  typedef struct {
    logic [BEFORE_BITS-1:0] upstream;
    logic                   sib_shift;
    status_word_t           status_sr;
    command_word_t          command_sr;
    logic [AFTER_W-1:0]     downstream;
  } path_t;

  path_t path;
  path_t other;
  bit    main_match;
  bit    other_match;
  bit    mismatch_reported;
  bit    sib_update;
  bit    capture_seen;
  bit    shift_seen;
  bit    model_known;
  bit    expect_busy;
  bit    sib_was_open;
  bit    sib_was_closed;

  function automatic logic path_out(path_t p);
    return (AFTER_BITS > 0) ? p.downstream[0] : p.sib_shift;
  endfunction

  function automatic path_t path_shift(path_t p, logic bit_in);
    path_t next = p;
    logic  client_in = p.upstream[0];
    next.upstream = {bit_in, p.upstream[BEFORE_BITS-1:1]};
    if (AFTER_BITS > 0) next.downstream = after_shift(p.downstream, p.sib_shift);
    if (sib_update) begin
      next.sib_shift  = p.status_sr[0];
      next.status_sr  = {p.command_sr[0], p.status_sr[STATUS_BITS-1:1]};
      next.command_sr = {client_in, p.command_sr[COMMAND_BITS-1:1]};
    end else begin
      next.sib_shift = client_in;
    end
    return next;
  endfunction

  function automatic void reset_client_ref();
    if (ref_in_flight()) ref_discard = 1'b1;
    sib_update        = 1'b0;
    capture_seen      = 1'b0;
    shift_seen        = 1'b0;
    ref_last          = '0;
    path.sib_shift    = 1'b0;
    path.status_sr    = '0;
    path.command_sr   = '0;
    other.sib_shift   = 1'b0;
    other.status_sr   = '0;
    other.command_sr  = '0;
  endfunction

  function automatic void reset_all_ref();
    expected.delete();
    ref_discard = 1'b0;
    reset_client_ref();
    ref_discard = 1'b0;
    model_known = 1'b0;
  endfunction

  // A command still running when the client sees the capture reads as busy.
  // The client sees the edge two to four clock cycles after it.
  function automatic void on_capture();
    command_word_t busy_word;
    command_word_t done_word;
    bit            pending_now;
    bit            near;
    busy_word            = ref_last;
    busy_word[ERROR_BIT] = 1'b1;
    busy_word[31:0]      = '0;
    done_word            = ref_last;
    pending_now          = ref_pending();
    near                 = 1'b0;
    if (pending_now && resp_state == RESP_WAIT && !ref_discard) begin
      done_word[ERROR_BIT] = resp_error;
      done_word[31:0]      = (resp_held.write || resp_error) ? '0 : resp_rdata;
    end
    if (pending_now && resp_state == RESP_WAIT) near = resp_done_at <= $time + longint'(5 * CLK_PS);
    if (pending_now && resp_state == RESP_DONE) near = 1'b1;
    if (pending_now != expect_busy && !near) begin
      fail($sformatf("command %s at capture", expect_busy ? "finished" : "still running"));
    end

    path.upstream  = BEFORE_CAPTURE;
    path.downstream   = AFTER_CAPTURE;
    path.sib_shift = sib_update;
    if (sib_update) begin
      path.status_sr  = status_expected;
      path.command_sr = pending_now ? busy_word : ref_last;
      covered[COV_STATUS]++;
    end
    other = path;
    if (sib_update && near) begin
      other.command_sr = done_word;
      covered[COV_EDGE_CAPTURE]++;
    end else if (sib_update && pending_now) begin
      covered[COV_BUSY_CAPTURE]++;
    end
    capture_seen      = 1'b1;
    shift_seen        = 1'b0;
    model_known       = 1'b1;
    main_match        = 1'b1;
    other_match       = 1'b1;
    mismatch_reported = 1'b0;
    if (sib_update) covered[COV_SCAN_OPEN]++;
    else covered[COV_SCAN_CLOSED]++;
  endfunction

  // A command that meets one still in progress is recorded with the error
  // flag, and only a response still to come is discarded
  function automatic void model_command(command_t command, bit in_progress, bit in_flight);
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

  function automatic void on_update();
    command_t command;
    if (!capture_seen) begin
      covered[COV_NO_CAPTURE_UPDATE]++;
      return;
    end
    if (!shift_seen) begin
      covered[COV_NO_SHIFT_UPDATE]++;
      return;
    end
    if (sib_update) begin
      command.write          = path.command_sr[WRITE_BIT];
      command.addr           = path.command_sr[ADDR_LSB+:16];
      command.data           = path.command_sr[31:0];
      if (meet_active) begin
        meet_command = command;
        meet_waiting = 1'b1;
      end else begin
        model_command(command, ref_pending(), ref_in_flight());
      end
      if (!path.sib_shift) covered[COV_CLOSE_WITH_COMMAND]++;
    end
    if (!sib_update && path.sib_shift) begin
      covered[COV_SIB_OPEN]++;
      if (sib_was_closed && sib_was_open) covered[COV_SIB_REOPEN]++;
      sib_was_open = 1'b1;
    end
    if (sib_update && !path.sib_shift) begin
      covered[COV_SIB_CLOSE]++;
      sib_was_closed = 1'b1;
    end
    sib_update = path.sib_shift;
  endfunction

  // The path acts on the TAP state held before the rising edge
  function automatic void on_rise();
    so_free = model_select && (tap_state == CAPTURE_DR || tap_state == SHIFT_DR);
    if (model_select && tap_state == CAPTURE_DR) begin
      on_capture();
    end else if (model_select && tap_state == SHIFT_DR) begin
      shift_seen = capture_seen;
      path  = path_shift(path, tdi);
      other = path_shift(other, tdi);
    end
  endfunction

  function automatic void on_fall();
    logic seen;
    if (model_select && tap_state == SHIFT_DR && model_known) begin
      seen        = tdo_q;
      main_match  = main_match && seen === path_out(path);
      other_match = other_match && seen === path_out(other);
      if (!main_match && !other_match && !mismatch_reported) begin
        fail($sformatf("tdo %b, expected %b", seen, path_out(path)));
        mismatch_reported = 1'b1;
      end
    end
    if (model_select && tap_state == UPDATE_DR) on_update();
    if (!model_select && tap_state == UPDATE_DR && shift_seen) covered[COV_DESELECTED_UPDATE]++;

    // Every update ends the scan, and the parent acts on its own bit
    if (tap_state == UPDATE_DR) begin
      capture_seen = 1'b0;
      shift_seen   = 1'b0;
      if (select && parent_next != parent_open) begin
        if (parent_open) covered[COV_PARENT_CLOSE]++;
        else covered[COV_PARENT_REOPEN]++;
        parent_open = parent_next;
        if (!parent_open) model_known = 1'b0;
      end
    end
    if (tap_state == UPDATE_IR) select = next_select;
    if (tap_state == TLR) reset_client_ref();
  endfunction

  // ==========================================================================
  // Output timing
  // ==========================================================================

  // The client's output must be settled SETUP_PS before the edge that takes
  // it: the next segment's rising edge, or the TDO flop's falling edge
  longint unsigned last_so_change = 0;
  longint unsigned last_take = 0;
  bit              timing_armed = 1'b0;

  // The output moves only after a rising edge in Capture-DR or Shift-DR.
  // A reset may move it until it has passed the client's synchronizer.
  bit              so_free = 1'b1;
  longint unsigned last_reset = 0;

  always @(posedge clk) begin
    if (!rst_n || !client_reset_n) last_reset = $time;
  end

  always @(client_so) begin
    if (!so_free && rst_n && client_reset_n && $time - last_reset > longint'(4 * CLK_PS)) begin
      fail("client output changed after a rising edge outside Capture-DR and Shift-DR");
    end
  end

  always @(client_so) begin
    if (timing_armed && $time - last_take < longint'(TCO_PS)) begin
      fail($sformatf("client output changed %0d ps after it was taken", $time - last_take));
    end
    last_so_change = $time;
  end

  function automatic void check_take();
    if (!(client_select && shift_en && rst_n && client_reset_n)) return;
    if (timing_armed && $time - last_so_change < longint'(SETUP_PS)) begin
      fail($sformatf("client output changed %0d ps before it was taken", $time - last_so_change));
    end
    last_take = $time;
  endfunction

  // ==========================================================================
  // TAP driver
  // ==========================================================================

  bit          step_request;
  bit          step_tms;
  bit          step_tdi;
  int unsigned timing_mode;

  task automatic clock(bit tms, bit tdi_bit = 1'b0);
    step_tms     = tms;
    step_tdi     = tdi_bit;
    step_request = 1'b1;
    wait (!step_request);
  endtask

  task automatic settle();
    if (($time % longint'(CLK_PS)) == longint'(CLK_PS) / 2) #1;
  endtask

  function automatic int unsigned phase(int unsigned limit_ps);
    unique case (timing_mode)
      0: return limit_ps;
      1: return limit_ps + $urandom_range(0, 2 * CLK_PS);
      default: return limit_ps * $urandom_range(1, 4) + $urandom_range(0, CLK_PS);
    endcase
  endfunction

  // One TCK period: low phase with TDI set, rising edge, high phase in which
  // the TAP state moves, falling edge
  initial begin
    tap_state_e next;
    forever begin
      wait (step_request);
      settle();
      tdi = step_tdi;
      #(phase(LOW_PS));
      settle();
      if (AFTER_BITS > 0) check_take();
      tck = 1'b1;
      on_rise();
      next = tap_next(tap_state, step_tms);
      #(TCO_PS);
      tap_state = next;
      if (tap_state == TLR) select = 1'b0;
      if (tap_state == UPDATE_DR && select && parent_next != parent_open) parent_pending = 1'b1;
      #(phase(HIGH_PS) - TCO_PS);
      settle();
      if (AFTER_BITS == 0) check_take();
      tck = 1'b0;
      #1;
      on_fall();
      step_request = 1'b0;
    end
  end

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

  task automatic idle_clocks(int unsigned count);
    repeat (count) clock(1'b0);
  endtask

  // Asynchronous assertion over at least one clock edge, release on a falling
  // clock edge. The network's own segments keep their contents.
  task automatic pulse_reset(int unsigned cycles);
    fork
      begin
        #($urandom_range(1, CLK_PS - 1));
        settle();
        rst_n = 1'b0;
        timing_armed = 1'b0;
        reset_all_ref();
        @(posedge clk);
        repeat (cycles) @(negedge clk);
        rst_n = 1'b1;
      end
    join_none
  endtask

  task automatic pulse_client_reset(int unsigned cycles);
    fork
      begin
        #($urandom_range(1, CLK_PS - 1));
        settle();
        force_client_reset = 1'b1;
        timing_armed = 1'b0;
        reset_client_ref();
        model_known = 1'b0;
        repeat (cycles) @(posedge clk);
        #($urandom_range(1, CLK_PS - 1));
        settle();
        force_client_reset = 1'b0;
      end
    join_none
  endtask

  // Instruction scan that selects or deselects the client's network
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
    DISTURB_RESET,
    DISTURB_CLIENT_RESET
  } disturb_e;

  // Data-register scan from Run-Test/Idle or Update-DR, ending in Update-DR.
  // bits[0] is shifted first. The status changes one period before capture.
  task automatic dr_scan(logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits, int unsigned length,
                         int pause_at, disturb_e disturb, int unsigned disturb_at);
    bit pause;
    bit last;
    randomize_status();
    clock(1'b1);
    clock(1'b0);
    if (length == 0) begin
      covered[COV_NO_SHIFT]++;
      clock(1'b1);
      clock(1'b1);
      return;
    end
    clock(1'b0);
    for (int unsigned i = 0; i < length; i++) begin
      if (i == disturb_at && disturb == DISTURB_RESET) begin
        pulse_reset($urandom_range(1, 3 * PERIOD_CYCLES));
        covered[COV_RESET_SHIFT]++;
      end
      if (i == disturb_at && disturb == DISTURB_CLIENT_RESET) begin
        pulse_client_reset($urandom_range(2, 3 * PERIOD_CYCLES));
        covered[COV_CLIENT_RESET_SHIFT]++;
      end
      last  = i + 1 == length;
      pause = int'(i) == pause_at;
      clock(last || pause, (i < $bits(bits)) ? bits[i] : 1'($urandom));
      if (pause) begin
        covered[COV_PAUSE]++;
        clock(1'b0);
        idle_clocks($urandom_range(0, 3));
        wait (rst_n && !force_client_reset);
        clock(1'b1);
        if (last) clock(1'b1);
        else clock(1'b0);
      end
    end
    if (pause_at != int'(length) - 1) begin
      wait (rst_n && !force_client_reset);
      clock(1'b1);
    end
  endtask

  // Scan vector for the current SIB state: the client's part is placed after
  // AFTER_BITS random bits, which end in the segment after the client
  function automatic logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] scan_bits(
      logic sib_bit, command_word_t command, output int unsigned length);
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    bits = $bits(bits)'({$urandom, $urandom, $urandom, $urandom});
    if (sib_update) begin
      bits[AFTER_BITS]                               = sib_bit;
      bits[AFTER_BITS+1+STATUS_BITS+:COMMAND_BITS]   = command;
      length                                         = AFTER_BITS + OPEN_BITS + BEFORE_BITS;
    end else begin
      bits[AFTER_BITS] = sib_bit;
      length           = AFTER_BITS + 1 + BEFORE_BITS;
    end
    return bits;
  endfunction

  function automatic command_word_t random_command();
    command_word_t command;
    command               = command_word_t'({$urandom, $urandom});
    command[ERROR_BIT]    = 1'($urandom);
    command[ADDR_LSB+:16] = 16'($urandom);
    return command;
  endfunction

  task automatic leave_update();
    if ($urandom_range(0, 1) == 0) begin
      clock(1'b0);
      idle_clocks($urandom_range(0, 3));
      if ($urandom_range(0, 3) == 0) begin
        #($urandom_range(1, 2 * PERIOD_CYCLES * CLK_PS));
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
    wait (rst_n && !force_client_reset);
    idle_clocks(1);
    timing_armed = 1'b1;
  endtask

  // ==========================================================================
  // Scenarios
  // ==========================================================================

  // The retargeter keeps the SIB open three times in four
  task automatic normal_scan();
    int unsigned length;
    int          pause_at;
    logic        sib_bit;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    sib_bit  = ($urandom_range(0, 3) != 0);
    bits     = scan_bits(sib_bit, random_command(), length);
    pause_at = -1;
    unique case ($urandom_range(0, 9))
      0: begin
        length = $urandom_range(0, 3);
        covered[COV_SHORT_SCAN]++;
      end
      1: begin
        length = length + $urandom_range(1, 40);
        covered[COV_LONG_SCAN]++;
      end
      default: ;
    endcase
    if (length > 0 && $urandom_range(0, 4) == 0) pause_at = $urandom_range(0, length - 1);
    dr_scan(bits, length, pause_at, DISTURB_NONE, 0);
    leave_update();
  endtask

  task automatic disturbed_scan(disturb_e disturb);
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, disturb, $urandom_range(0, length - 1));
    drain();
  endtask

  task automatic unselected_scan();
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    ir_scan(1'b0);
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    covered[COV_UNSELECTED]++;
    clock(1'b0);
    ir_scan(1'b1);
  endtask

  // Test-Logic-Reset through TMS resets the client, then reselect
  task automatic tlr_sequence();
    drain();
    repeat (5) clock(1'b1);
    covered[COV_TLR]++;
    clock(1'b0);
    ir_scan(1'b1);
  endtask

  // A slow command is captured as busy, and the next update is dropped, or a
  // reset meets it
  task automatic busy_sequence();
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    open_sib();
    latency_min = SLOW_LATENCY;
    latency_max = SLOW_LATENCY;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    expect_busy = 1'b1;
    unique case ($urandom_range(0, 3))
      0: begin
        bits = scan_bits(1'b1, random_command(), length);
        dr_scan(bits, length, -1, DISTURB_NONE, 0);
        clock(1'b0);
      end
      1: begin
        clock(1'b0);
        repeat (5) clock(1'b1);
        covered[COV_TLR]++;
        covered[COV_CLIENT_RESET_BUSY]++;
        clock(1'b0);
        ir_scan(1'b1);
      end
      2: begin
        clock(1'b0);
        idle_clocks(2);
        pulse_client_reset($urandom_range(2, 3 * PERIOD_CYCLES));
        covered[COV_CLIENT_RESET_BUSY]++;
        idle_clocks(2);
        wait (!force_client_reset);
      end
      default: begin
        clock(1'b0);
        idle_clocks(2);
        pulse_reset($urandom_range(1, 3 * PERIOD_CYCLES));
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
  // of the two words. The latency is counted from the request.
  task automatic edge_sequence();
    int unsigned length;
    command_word_t command;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    open_sib();
    timing_mode = 0;
    latency_min = 3 * PERIOD_CYCLES - TCK_HIGH - 4;
    latency_max = 3 * PERIOD_CYCLES - TCK_HIGH + 1;
    command = random_command();
    command[WRITE_BIT] = 1'b0;
    bits = scan_bits(1'b1, command, length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    expect_busy = 1'b1;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    expect_busy = 1'b0;
    drain();
    latency_min = 1;
    latency_max = FAST_LATENCY;
  endtask

  // The second update is seen about OFFSET cycles before the first command's
  // done pulse (negative) or after it, give or take the cycle by which the
  // client may see a TCK edge late. The command still in progress when the
  // update is seen is the one whose request is held in that cycle, so the
  // second command is dropped and reported when done comes in that cycle or
  // later, and performed otherwise. The scan that follows captures the
  // outcome.
  task automatic meet_sequence(int offset);
    int unsigned   length;
    int unsigned   requests_before;
    longint        seen;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    open_sib();
    timing_mode  = 0;
    meet_offset  = offset;
    meet_release = 0;
    meet_armed   = 1'b1;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    while (resp_state != RESP_WAIT) @(posedge clk);
    requests_before = requests_expected;

    meet_active = 1'b1;
    expect_busy = 1'b1;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    expect_busy = 1'b0;
    while (meet_active || meet_armed) @(posedge clk);

    seen = longint'(meet_done) - longint'(meet_update);
    if (seen < longint'(offset) - 1 || seen > longint'(offset) + 1) begin
      fail($sformatf("meeting at offset %0d: done in cycle %0d, update seen in cycle %0d", offset,
                     meet_done, meet_update));
    end
    if (meet_dropped != (seen >= 0)) begin
      fail($sformatf("meeting %0d cycles after done modelled as %s", -seen,
                     meet_dropped ? "dropped" : "performed"));
    end
    if (requests_expected != requests_before + (meet_dropped ? 0 : 1)) begin
      fail($sformatf("meeting at offset %0d: %0d requests expected after it, %0d before",
                     offset, requests_expected, requests_before));
    end
    if (seen < 0) covered[COV_MEET_ISSUED]++;
    else if (seen == 0) covered[COV_MEET_AT_DONE]++;
    else covered[COV_MEET_IN_FLIGHT]++;

    clock(1'b0);
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    drain();
  endtask

  task automatic open_sib();
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    if (sib_update) return;
    bits = scan_bits(1'b1, '0, length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    drain();
  endtask

  // Open, close with a command, reopen, and close again
  task automatic sib_sequence();
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    for (int round = 0; round < 4; round++) begin
      bits = scan_bits(1'(round % 2 == 0), random_command(), length);
      dr_scan(bits, length, -1, DISTURB_NONE, 0);
      drain();
    end
  endtask

  // Parent SIB closed by the scan that carries a command, which must still be
  // performed once, at a TCK phase swept over one clock period. The closed
  // parent scans once, reopens, and a capture then update with no shift
  // performs nothing stale.
  task automatic parent_sequence(int unsigned offset_ps);
    int unsigned length;
    logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
    drain();
    open_sib();
    #(offset_ps);
    parent_next = 1'b0;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    clock(1'b0);
    if (parent_open_client) fail("parent SIB did not close");
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    clock(1'b0);
    parent_next = 1'b1;
    bits = scan_bits(1'b1, random_command(), length);
    dr_scan(bits, length, -1, DISTURB_NONE, 0);
    clock(1'b0);
    dr_scan(bits, 0, -1, DISTURB_NONE, 0);
    drain();
  endtask

  // Select falls in Exit1-DR, so the update that follows is not the
  // client's and clears the scan behind it
  task automatic deselected_update();
    drain();
    open_sib();
    randomize_status();
    clock(1'b1);
    clock(1'b0);
    repeat (4) clock(1'b0, 1'($urandom));
    clock(1'b1, 1'($urandom));
    parent_open        = 1'b0;
    parent_open_client = 1'b0;
    model_known        = 1'b0;
    clock(1'b1);
    clock(1'b0);
    parent_open        = 1'b1;
    parent_open_client = 1'b1;
    dr_scan('0, 0, -1, DISTURB_NONE, 0);
    drain();
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    int unsigned pick;
    cover_e      kind;
    bit          missing;

    rst_n              = 1'b0;
    tck                = 1'b0;
    tck_client         = 1'b0;
    tdi                = 1'b0;
    before_q           = '0;
    after_q            = '0;
    force_client_reset = 1'b0;
    expect_busy        = 1'b0;
    timing_mode        = 0;
    latency_min        = 1;
    latency_max        = FAST_LATENCY;
    sib_was_open       = 1'b0;
    sib_was_closed     = 1'b0;
    parent_open        = 1'b1;
    parent_open_client = 1'b1;
    parent_next        = 1'b1;
    parent_pending     = 1'b0;
    for (int c = 0; c < COV_COUNT; c++) covered[c] = 0;
    path  = '{default: '0};
    other = '{default: '0};
    randomize_status();
    reset_all_ref();

    // The block leaves reset while the network shifts, so the update that
    // ends this scan has no capture behind it and must neither open the SIB
    // nor perform a command
    select    = 1'b1;
    tap_state = SHIFT_DR;
    #($urandom_range(1, 4 * CLK_PS));
    @(negedge clk);
    rst_n = 1'b1;
    for (int i = 0; i < 20; i++) clock(1'b0, 1'b1);
    clock(1'b1, 1'b1);
    clock(1'b1);
    drain();
    timing_armed = 1'b1;

    // Directed: open, write, read back, close
    sib_sequence();
    open_sib();
    begin
      int unsigned length;
      logic [OPEN_BITS+BEFORE_BITS+AFTER_BITS-1:0] bits;
      bits = scan_bits(1'b1, {1'b0, 1'b1, 16'h0028, 32'h0000_000F}, length);
      dr_scan(bits, length, -1, DISTURB_NONE, 0);
      drain();
      bits = scan_bits(1'b1, {1'b0, 1'b0, 16'h0028, 32'h0}, length);
      dr_scan(bits, length, -1, DISTURB_NONE, 0);
      drain();
      bits = scan_bits(1'b0, {1'b0, 1'b0, 16'h0014, 32'h0}, length);
      dr_scan(bits, length, -1, DISTURB_NONE, 0);
      drain();

      // Capture straight to update, closed and then open
      dr_scan(bits, 0, -1, DISTURB_NONE, 0);
      drain();
      open_sib();
      dr_scan(bits, 0, -1, DISTURB_NONE, 0);
      drain();
    end

    // Update swept across the completion of the command before it, at a
    // TCK phase moved by a fifth of a clock period each round
    for (int round = 0; round < 5; round++) begin
      #(CLK_PS / 5);
      for (int offset = 1 - int'(TCK_HIGH); offset <= 2; offset++) meet_sequence(offset);
    end

    // Parent SIB over one clock period, and an update with select low
    for (int unsigned step = 0; step < 8; step++) parent_sequence(step * CLK_PS / 8 + 1);
    deselected_update();

    for (int unsigned scan = 0; scan < SCANS; scan++) begin
      pick = $urandom_range(0, 99);
      timing_mode = ($urandom_range(0, 9) < 7) ? 0 : $urandom_range(1, 2);
      if (timing_mode == 0) covered[COV_AT_LIMIT]++;
      else covered[COV_SLOW_TCK]++;

      // Random phase between TCK and the clock
      if (tap_state == RTI) #($urandom_range(1, 3 * CLK_PS));

      if (pick < 60) normal_scan();
      else if (pick < 65) disturbed_scan(DISTURB_RESET);
      else if (pick < 70) disturbed_scan(DISTURB_CLIENT_RESET);
      else if (pick < 74) unselected_scan();
      else if (pick < 77) tlr_sequence();
      else if (pick < 82) sib_sequence();
      else if (pick < 86) edge_sequence();
      else if (pick < 88) parent_sequence($urandom_range(1, CLK_PS));
      else begin
        timing_mode = $urandom_range(0, 1);
        busy_sequence();
      end
    end
    drain();

    missing = 1'b0;
    for (int c = 0; c < COV_COUNT; c++) begin
      kind = cover_e'(c);
      if (case_missing(kind.name(), 24, covered[c])) missing = 1'b1;
    end
    if (requests != requests_expected) begin
      fail($sformatf("%0d requests, %0d expected", requests, requests_expected));
    end
    $display("TCK high %0d low %0d cycles, %0d bits after, scans %0d, requests %0d, errors %0d",
             TCK_HIGH, TCK_LOW, AFTER_BITS, SCANS, requests, errors);
    finish_unit("tb_amb_ijtag", missing);
  end

  // Watchdog
  initial begin
    watchdog("tb_amb_ijtag", longint'(SCANS) * longint'(1200 * PERIOD_CYCLES * CLK_PS) +
                             longint'(40_000 * PERIOD_CYCLES * CLK_PS));
  end

endmodule
