// ============================================================================
// tb_amb_mem.sv : amb_mem unit testbench against a store model
// ============================================================================

`timescale 1ns / 1ps

module tb_amb_mem;
  import amb_pkg::*;

  parameter int unsigned STORE_WORDS = 512;
  parameter int unsigned CYCLES = 200000;

  localparam int unsigned BANK_DEPTH = STORE_WORDS / BANKS;
  localparam int unsigned LANES = 2 * STORE_WORDS;
  localparam int unsigned APB_WAIT = 3;
  localparam int unsigned SLOTS = 4;
  localparam int unsigned MACRO_DEPTH = 256;

  // An APB access waits at most APB_WAIT cycles for its slot, and its
  // answer follows the grant by MEM_LATENCY cycles.
  localparam int unsigned APB_BOUND = APB_WAIT + MEM_LATENCY;

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  apb_store_req_t               apb_req;
  apb_store_rsp_t               apb_rsp;
  bank_req_t      [CLIENTS-1:0] client_req;
  bank_rsp_t      [CLIENTS-1:0] client_rsp;

  amb_mem #(
    .STORE_WORDS(STORE_WORDS)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .apb_store_req_i(apb_req),
    .apb_store_rsp_o(apb_rsp),
    .client_req_i   (client_req),
    .client_rsp_o   (client_rsp)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Store model
  // ==========================================================================

  // Lane 2w holds bits 31:0 of word w and lane 2w+1 bits 63:32. Each lane
  // is stored with its even (bit 0) and odd (bit 1) parity bit.
  logic [31:0] lane_value   [LANES];
  logic [ 1:0] lane_parity  [LANES];
  bit          lane_known   [LANES];

  // Upset history since the last write, for the read classes below
  bit          lane_injected[LANES];
  int unsigned lane_upsets  [LANES];
  bit          lane_simple  [LANES];
  bit          lane_rewritten[LANES];

  // A read returns a clean lane (written without injection, not upset
  // since) or a lane upset once by one bit or two adjacent bits
  typedef struct packed {
    logic       valid;
    logic [1:0] clean;
    logic [1:0] upset_once;
  } read_class_t;

  typedef struct {
    bit          valid;
    logic [63:0] data;
    logic [3:0]  parity;
    logic [1:0]  known;
    logic [1:0]  upset;
    read_class_t class_of;
  } client_return_t;

  typedef struct {
    bit          valid;
    logic [31:0] data;
    bit          known;
    bit          read;
    bit          flagged;
    bit          upset;
    bit          rewritten;
    read_class_t class_of;
  } apb_return_t;

  client_return_t client_return   [SLOTS] [CLIENTS][BANKS];
  apb_return_t    apb_return      [SLOTS];

  // Classes of the answers of the current cycle, for the read properties
  read_class_t    port_expect;
  read_class_t    client_expect   [CLIENTS][BANKS];

  // Reference arbiter state
  int unsigned    apb_wait        [BANKS];
  bit             apb_in_flight;
  bit             apb_answered;
  int unsigned    apb_valid_cycle;

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int unsigned    errors = 0;
  int unsigned    cycle = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  typedef enum int {
    COV_CLIENT_READ_CHECKED,
    COV_CLIENT_WRITE,
    COV_APB_READ_CHECKED,
    COV_APB_WRITE,
    COV_APB_FORCED,
    COV_APB_FREE_SLOT,
    COV_APB_WAIT_LIMIT,
    COV_BOTH_BANKS,
    COV_ALL_CLIENTS_WAITING,
    COV_LOWER_CLIENT_WAITED,
    COV_READ_AFTER_WRITE,
    COV_RESET_MID_TRAFFIC,
    COV_FIRST_CYCLE_ACCESS,
    COV_KEPT_THROUGH_RESET,
    COV_WRITE_STORED,
    COV_APB_INJECT_EVEN,
    COV_APB_INJECT_ODD,
    COV_APB_INJECT_BOTH,
    COV_CLIENT_WRITE_INJECT_WAITING,
    COV_UPSET_ONE_BIT,
    COV_UPSET_TWO_BITS,
    COV_UPSET_PARITY_BIT,
    COV_UPSET_MANY_BITS,
    COV_APB_READ_FLAGGED,
    COV_APB_READ_UPSET_FLAGGED,
    COV_APB_READ_UPSET_UNFLAGGED,
    COV_APB_READ_REWRITTEN,
    COV_CLIENT_READ_UPSET,
    COV_CLIENT_READ_INJECTED,
    COV_DUMP_WITHDRAWN,
    COV_WRITE_IN_RESET,
    COV_COUNT
  } cover_e;

  int unsigned covered[COV_COUNT];

  // Resets so far, and the reset count at each lane's last write
  int unsigned resets;
  int unsigned lane_epoch[LANES];

  task automatic reset_model();
    for (int unsigned s = 0; s < SLOTS; s++) begin
      apb_return[s] = '{
          valid: 1'b0,
          data: '0,
          known: 1'b0,
          read: 1'b0,
          flagged: 1'b0,
          upset: 1'b0,
          rewritten: 1'b0,
          class_of: '0
      };
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          client_return[s][c][b] = '{
              valid: 1'b0,
              data: '0,
              parity: '0,
              known: '0,
              upset: '0,
              class_of: '0
          };
        end
      end
    end
    for (int unsigned b = 0; b < BANKS; b++) apb_wait[b] = 0;
    apb_in_flight = 1'b0;
    apb_answered  = 1'b0;
  endtask

  // ==========================================================================
  // Parity
  // ==========================================================================

  // Bit 0 covers the even data bits and bit 1 the odd ones
  function automatic logic [1:0] parity_of(logic [31:0] data);
    return {^(data & 32'hAAAA_AAAA), ^(data & 32'h5555_5555)};
  endfunction

  function automatic read_class_t class_of_lanes(int unsigned first, int unsigned count);
    read_class_t result = '0;
    result.valid = 1'b1;
    for (int unsigned l = 0; l < count; l++) begin
      int unsigned lane = first + l;
      bit written = lane_known[lane] && !lane_injected[lane];
      result.clean[l]      = written && lane_upsets[lane] == 0;
      result.upset_once[l] = written && lane_upsets[lane] == 1 && lane_simple[lane];
    end
    return result;
  endfunction

  // Writes and upsets of this cycle. The macro takes a write at the second
  // edge after its grant, so both reach the lane arrays at the falling edge
  // after that one, when no macro access is under way.
  typedef struct {
    bit          check;
    int unsigned check_index;
    logic [33:0] check_word;
    bit          upset;
    int unsigned upset_index;
    logic [33:0] upset_mask;
  } array_access_t;

  array_access_t array_access[BANKS][2];
  array_access_t array_due   [BANKS][2];

  task automatic clear_array_access();
    for (int unsigned b = 0; b < BANKS; b++) begin
      for (int unsigned l = 0; l < 2; l++) begin
        array_access[b][l] = '{check: 1'b0, check_index: 0, check_word: '0, upset: 1'b0,
                               upset_index: 0, upset_mask: '0};
      end
    end
  endtask

  // The lane's own word in its bank array
  task automatic record_write(int unsigned lane, logic [31:0] data, logic [1:0] parity,
                              bit injected);
    int unsigned word = lane / 2;
    int unsigned bank = word % BANKS;
    lane_rewritten[lane] = lane_known[lane] && lane_upsets[lane] != 0;
    lane_value[lane]    = data;
    lane_parity[lane]   = parity;
    lane_known[lane]    = 1'b1;
    lane_epoch[lane]    = resets;
    lane_injected[lane] = injected;
    lane_upsets[lane]   = 0;
    lane_simple[lane]   = 1'b1;
    array_access[bank][lane%2].check       = 1'b1;
    array_access[bank][lane%2].check_index = word / BANKS;
    array_access[bank][lane%2].check_word  = {parity, data};
  endtask

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================

  task automatic check_returns();
    int unsigned slot = cycle % SLOTS;

    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        client_return_t wanted = client_return[slot][c][b];
        if (client_rsp[c][b].rvalid != wanted.valid) begin
          fail($sformatf(
               "client %0d bank %0d rvalid %0d, expected %0d",
               c,
               b,
               client_rsp[c][b].rvalid,
               wanted.valid
               ));
        end else if (wanted.valid) begin
          for (int unsigned l = 0; l < 2; l++) begin
            if (wanted.known[l] && client_rsp[c][b].rdata[32*l+:32] != wanted.data[32*l+:32]) begin
              fail($sformatf(
                   "client %0d bank %0d lane %0d data %h, expected %h",
                   c,
                   b,
                   l,
                   client_rsp[c][b].rdata[32*l+:32],
                   wanted.data[32*l+:32]
                   ));
            end

            // Parity is returned as stored, whether it matches or not
            if (wanted.known[l] && client_rsp[c][b].rpar[2*l+:2] != wanted.parity[2*l+:2]) begin
              fail($sformatf(
                   "client %0d bank %0d lane %0d parity %b, expected %b",
                   c,
                   b,
                   l,
                   client_rsp[c][b].rpar[2*l+:2],
                   wanted.parity[2*l+:2]
                   ));
            end
            if (wanted.known[l] && wanted.upset[l]) covered[COV_CLIENT_READ_UPSET]++;
            if (wanted.known[l] && parity_of(wanted.data[32*l+:32]) != wanted.parity[2*l+:2]) begin
              covered[COV_CLIENT_READ_INJECTED]++;
            end
          end
          if (wanted.known == 2'b11) covered[COV_CLIENT_READ_CHECKED]++;
        end
        client_return[slot][c][b].valid = 1'b0;
      end
    end

    if (apb_rsp.error && !apb_rsp.ready) fail("APB error without ready");
    if (apb_rsp.ready != apb_return[slot].valid) begin
      fail($sformatf("APB ready %0d, expected %0d", apb_rsp.ready, apb_return[slot].valid));
    end else if (apb_rsp.ready) begin
      apb_return_t wanted = apb_return[slot];
      if (wanted.known && apb_rsp.rdata != wanted.data) begin
        fail($sformatf("APB read data %h, expected %h", apb_rsp.rdata, wanted.data));
      end

      // A read is flagged exactly when the lane's stored parity mismatches
      if (!wanted.read && apb_rsp.error) begin
        fail("APB error on a write");
      end else if (wanted.known && apb_rsp.error != wanted.flagged) begin
        fail($sformatf("APB error %0d, expected %0d", apb_rsp.error, wanted.flagged));
      end
      if (wanted.known && wanted.flagged) covered[COV_APB_READ_FLAGGED]++;
      if (wanted.known && wanted.upset) begin
        covered[wanted.flagged ? COV_APB_READ_UPSET_FLAGGED : COV_APB_READ_UPSET_UNFLAGGED]++;
      end
      if (wanted.known && wanted.rewritten && !wanted.upset) covered[COV_APB_READ_REWRITTEN]++;
      if (apb_return[slot].known && !apb_req.write) covered[COV_APB_READ_CHECKED]++;
      if (cycle - apb_valid_cycle > APB_BOUND) begin
        fail($sformatf("APB answered %0d cycles after its request", cycle - apb_valid_cycle));
      end
      apb_answered = 1'b1;
    end
    apb_return[slot].valid = 1'b0;
  endtask

  // Fixed priority over the clients, APB in a free slot or after APB_WAIT
  task automatic arbitrate();
    int unsigned slot = (cycle + MEM_LATENCY) % SLOTS;
    int unsigned waiting_clients;

    for (int unsigned b = 0; b < BANKS; b++) begin
      int expect_client = -1;
      bit apb_valid = apb_req.valid && !apb_in_flight && apb_req.addr[1] == 1'(b);
      bit apb_wins = 1'b0;

      if (apb_valid && apb_wait[b] == APB_WAIT) begin
        apb_wins = 1'b1;
      end else begin
        for (int c = CLIENTS - 1; c >= 0; c--) begin
          if (client_req[c][b].valid) expect_client = c;
        end
        apb_wins = apb_valid && expect_client < 0;
      end

      waiting_clients = 0;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        if (client_req[c][b].valid) waiting_clients++;
        if (client_rsp[c][b].gnt != (int'(c) == expect_client)) begin
          fail($sformatf(
               "bank %0d client %0d gnt %0d, expected %0d",
               b,
               c,
               client_rsp[c][b].gnt,
               int'(c) == expect_client
               ));
        end
      end
      if (waiting_clients == CLIENTS) covered[COV_ALL_CLIENTS_WAITING]++;
      if (expect_client >= 0 && client_req[CLIENTS-1][b].valid && expect_client != CLIENTS - 1) begin
        covered[COV_LOWER_CLIENT_WAITED]++;
      end

      // APB wait count
      if (apb_valid && !apb_wins) begin
        apb_wait[b]++;
        if (apb_wait[b] == APB_WAIT) covered[COV_APB_WAIT_LIMIT]++;
      end else begin
        apb_wait[b] = 0;
      end

      // Model access
      if (apb_wins) begin
        int unsigned lane = int'(apb_req.addr);
        covered[waiting_clients!=0?COV_APB_FORCED : COV_APB_FREE_SLOT]++;
        apb_in_flight = 1'b1;
        if (apb_req.write) begin
          record_write(lane, apb_req.wdata, parity_of(apb_req.wdata) ^ apb_req.inject,
                       apb_req.inject != '0);
          covered[COV_APB_WRITE]++;
          if (apb_req.inject == 2'b01) covered[COV_APB_INJECT_EVEN]++;
          if (apb_req.inject == 2'b10) covered[COV_APB_INJECT_ODD]++;
          if (apb_req.inject == 2'b11) covered[COV_APB_INJECT_BOTH]++;
        end
        apb_return[slot] = '{
            valid: 1'b1,
            data: lane_value[lane],
            known: !apb_req.write && lane_known[lane],
            read: !apb_req.write,
            flagged: parity_of(lane_value[lane]) != lane_parity[lane],
            upset: lane_upsets[lane] != 0,
            rewritten: lane_rewritten[lane],
            class_of: apb_req.write ? '0 : class_of_lanes(lane, 1)
        };
      end else if (expect_client >= 0) begin
        mem_req_t    request = client_req[expect_client][b];
        int unsigned word = 2 * int'(request.addr) + b;
        if (request.write) begin
          record_write(2 * word, request.wdata[31:0], parity_of(request.wdata[31:0]), 1'b0);
          record_write(2 * word + 1, request.wdata[63:32], parity_of(request.wdata[63:32]), 1'b0);
          covered[COV_CLIENT_WRITE]++;
          if (apb_req.valid && apb_req.write && apb_req.inject != '0) begin
            covered[COV_CLIENT_WRITE_INJECT_WAITING]++;
          end
        end else begin
          if (lane_known[2*word]) covered[COV_READ_AFTER_WRITE]++;
          if (lane_known[2*word] && lane_epoch[2*word] < resets) covered[COV_KEPT_THROUGH_RESET]++;
          client_return[slot][expect_client][b] = '{
              valid: 1'b1,
              data: {lane_value[2*word+1], lane_value[2*word]},
              parity: {lane_parity[2*word+1], lane_parity[2*word]},
              known: {lane_known[2*word+1], lane_known[2*word]},
              upset: {lane_upsets[2*word+1] != 0, lane_upsets[2*word] != 0},
              class_of: class_of_lanes(2 * word, 2)
          };
        end
      end
    end

    if (client_rsp[0][0].gnt || client_rsp[1][0].gnt || client_rsp[2][0].gnt ||
        client_rsp[3][0].gnt || client_rsp[4][0].gnt) begin
      if (client_rsp[0][1].gnt || client_rsp[1][1].gnt || client_rsp[2][1].gnt ||
          client_rsp[3][1].gnt || client_rsp[4][1].gnt) begin
        covered[COV_BOTH_BANKS]++;
      end
    end
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  int unsigned load;
  int unsigned hot_words;
  int unsigned phase_left;
  int unsigned reset_cycles;
  bit          first_after_reset;

  function automatic logic [BANK_AW-1:0] pick_bank_addr();
    if (hot_words != 0) return BANK_AW'(rnd(hot_words));
    return BANK_AW'(rnd(BANK_DEPTH));
  endfunction

  // One bit or two adjacent bits, the parity bits included, or any pattern
  function automatic logic [33:0] new_upset_mask();
    int unsigned pick = rnd(4);
    logic [33:0] mask;
    if (pick == 0) begin
      mask = 34'(1) << rnd(34);
      covered[COV_UPSET_ONE_BIT]++;
    end else if (pick < 3) begin
      mask = 34'(3) << rnd(33);
      covered[COV_UPSET_TWO_BITS]++;
    end else begin
      do mask = 34'(rnd64()); while (mask == '0);
      covered[COV_UPSET_MANY_BITS]++;
    end
    if (mask[33:32] != '0) covered[COV_UPSET_PARITY_BIT]++;
    return mask;
  endfunction

  // Flips bits of a written lane in its array, as an upset in the macro would
  task automatic upset_lane();
    int unsigned lane = hot_words != 0 ? rnd(4 * hot_words) : rnd(LANES);
    int unsigned word = lane / 2;
    logic [33:0] mask;
    bit simple;
    if (!lane_known[lane]) return;
    mask   = new_upset_mask();
    simple = $countones(mask) == 1 || ($countones(mask) == 2 && (mask & (mask >> 1)) != '0);
    lane_value[lane]  ^= mask[31:0];
    lane_parity[lane] ^= mask[33:32];
    lane_upsets[lane]++;
    lane_simple[lane] = lane_simple[lane] && simple;
    array_access[word%BANKS][lane%2].upset       = 1'b1;
    array_access[word%BANKS][lane%2].upset_index = word / BANKS;
    array_access[word%BANKS][lane%2].upset_mask  = mask;
  endtask

  function automatic mem_req_t new_request();
    mem_req_t request;
    request.valid = 1'b1;
    request.write = chance(40);
    request.addr  = pick_bank_addr();
    request.wdata = {32'(rnd64()), 32'(rnd64())};
    return request;
  endfunction

  task automatic new_apb_request();
    apb_store_req_t request;
    request.valid = 1'b1;
    request.write = chance(45);
    if (hot_words != 0) request.addr = (STORE_AW + 1)'(rnd(4 * hot_words));
    else request.addr = (STORE_AW + 1)'(rnd(LANES));
    request.wdata = 32'(rnd64());
    request.inject = chance(25) ? 2'(1 + rnd(3)) : 2'b00;
    apb_req <= request;
    apb_valid_cycle = cycle + 1;
  endtask

  task automatic drive();
    // Traffic phases: light, heavy and saturated, on the whole store or a few words
    if (phase_left == 0) begin
      int unsigned pick = rnd(4);
      load       = pick == 0 ? 10 : (pick == 1 ? 40 : (pick == 2 ? 75 : 95));
      hot_words  = chance(40) ? 1 + rnd(8) : 0;
      phase_left = 500 + rnd(2000);
    end else begin
      phase_left--;
    end

    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        bit done = client_req[c][b].valid && client_rsp[c][b].gnt;
        if (!client_req[c][b].valid || done) begin
          if (first_after_reset || chance(load)) client_req[c][b] <= new_request();
          else if (done) client_req[c][b] <= '0;
        end else if (c == CLIENT_DUMP && chance(3)) begin
          // A blocked dump drops its waiting write
          client_req[c][b] <= '0;
          covered[COV_DUMP_WITHDRAWN]++;
        end
      end
    end

    if (!apb_req.valid || apb_rsp.ready) begin
      if (first_after_reset || chance(30)) new_apb_request();
      else apb_req <= '0;
    end
  endtask

  // Reset is asserted and released half a cycle away from the clock edge
  always @(negedge clk) begin
    if (reset_cycles != 0) begin
      rst_n <= 1'b0;
      reset_cycles--;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // ==========================================================================
  // Main loop
  // ==========================================================================

  always @(posedge clk) begin
    array_due = array_access;
    clear_array_access();
    if (!rst_n) begin
      // rst_ni gates the chip enable, so a write due at an edge in reset is
      // not made, and its lane is undefined until written again
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned l = 0; l < 2; l++) begin
          if (array_due[b][l].check) begin
            lane_known[(array_due[b][l].check_index * BANKS + b) * 2 + l] = 1'b0;
            array_due[b][l].check = 1'b0;
            covered[COV_WRITE_IN_RESET]++;
          end
        end
      end
      reset_model();
      if (apb_rsp.ready) fail("APB ready in reset");
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        for (int unsigned b = 0; b < BANKS; b++) begin
          if (client_rsp[c][b].rvalid) fail("rvalid in reset");
        end
      end

      // Requests in the first cycle after reset
      if (reset_cycles == 0) begin
        first_after_reset = 1'b1;
        drive();
        first_after_reset = 1'b0;
        covered[COV_FIRST_CYCLE_ACCESS]++;
      end
    end else begin
      check_returns();

      // The answered request is still up in its answer cycle and takes no slot
      arbitrate();
      if (apb_answered) begin
        apb_in_flight = 1'b0;
        apb_answered  = 1'b0;
      end
      drive();
      if (chance(5)) upset_lane();

      // Reset in mid-traffic, with the requesters reset alongside
      if (rnd(3000) == 0) begin
        reset_cycles = 1 + rnd(3);
        resets++;
        apb_req    <= '0;
        client_req <= '0;
        covered[COV_RESET_MID_TRAFFIC]++;
      end
    end
    cycle++;

    // Read classes of the answers due at the next edge
    port_expect <= apb_return[cycle%SLOTS].valid ? apb_return[cycle%SLOTS].class_of : '0;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        client_expect[c][b] <= client_return[cycle%SLOTS][c][b].valid ?
            client_return[cycle%SLOTS][c][b].class_of : '0;
      end
    end
  end

  // ==========================================================================
  // Lane arrays
  // ==========================================================================

  task automatic check_stored(int unsigned bank, int unsigned lane, int unsigned index,
                              logic [33:0] stored);
    if (stored != array_due[bank][lane].check_word) begin
      fail($sformatf(
           "bank %0d lane %0d word %0d stored %h, expected %h",
           bank,
           lane,
           index,
           stored,
           array_due[bank][lane].check_word
           ));
    end
    covered[COV_WRITE_STORED]++;
  endtask

  // The macro build keeps each lane in BANK_DEPTH / 256 macro models
  for (genvar b = 0; b < BANKS; b++) begin : g_array
    for (genvar l = 0; l < 2; l++) begin : g_lane
`ifdef SYNTHESIS
      for (genvar m = 0; m < BANK_DEPTH / MACRO_DEPTH; m++) begin : g_macro
        always @(negedge clk) begin
          automatic array_access_t access = array_due[b][l];
          if (access.check && access.check_index / MACRO_DEPTH == m) begin
            check_stored(b, l, access.check_index,
                         dut.g_bank[b].g_lane[l].u_sram.g_macro[m].u_macro.memory[
                         access.check_index%MACRO_DEPTH]);
          end
          if (access.upset && access.upset_index / MACRO_DEPTH == m) begin
            dut.g_bank[b].g_lane[l].u_sram.g_macro[m].u_macro.memory[
                access.upset_index%MACRO_DEPTH] ^= access.upset_mask;
          end
        end
      end
`else
      always @(negedge clk) begin
        automatic array_access_t access = array_due[b][l];
        if (access.check) begin
          check_stored(b, l, access.check_index,
                       dut.g_bank[b].g_lane[l].u_sram.memory[access.check_index]);
        end
        if (access.upset) begin
          dut.g_bank[b].g_lane[l].u_sram.memory[access.upset_index] ^= access.upset_mask;
        end
      end
`endif
    end
  end

  // ==========================================================================
  // Read properties
  // ==========================================================================

  // A port read of a lane upset once is flagged, and a clean one is not
  upset_flagged_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_rsp.ready && port_expect.valid && port_expect.upset_once[0] |-> apb_rsp.error)
  else fail("upset lane not flagged on the port");

  written_not_flagged_port :
  assert property (@(posedge clk) disable iff (!rst_n)
                   apb_rsp.ready && port_expect.valid && port_expect.clean[0] |-> !apb_rsp.error)
  else fail("clean lane flagged on the port");

  // A client sees the same through the parity bits it is given
  for (genvar c = 0; c < CLIENTS; c++) begin : g_client_check
    for (genvar b = 0; b < BANKS; b++) begin : g_bank_check
      for (genvar l = 0; l < 2; l++) begin : g_lane_check
        upset_flagged_client :
        assert property (@(posedge clk) disable iff (!rst_n)
                         client_rsp[c][b].rvalid && client_expect[c][b].valid &&
                         client_expect[c][b].upset_once[l]
                         |-> parity_of(client_rsp[c][b].rdata[32*l+:32]) !=
                             client_rsp[c][b].rpar[2*l+:2])
        else fail($sformatf("upset lane not flagged to client %0d bank %0d lane %0d", c, b, l));

        written_not_flagged_client :
        assert property (@(posedge clk) disable iff (!rst_n)
                         client_rsp[c][b].rvalid && client_expect[c][b].valid &&
                         client_expect[c][b].clean[l]
                         |-> parity_of(client_rsp[c][b].rdata[32*l+:32]) ==
                             client_rsp[c][b].rpar[2*l+:2])
        else fail($sformatf("clean lane flagged to client %0d bank %0d lane %0d", c, b, l));
      end
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    longint unsigned seed = 1;
    bit missing = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rnd_seed(64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hD1B5_4A32_D192_ED03));

    for (int unsigned l = 0; l < LANES; l++) begin
      lane_known[l]     = 1'b0;
      lane_epoch[l]     = 0;
      lane_parity[l]    = '0;
      lane_injected[l]  = 1'b0;
      lane_upsets[l]    = 0;
      lane_simple[l]    = 1'b1;
      lane_rewritten[l] = 1'b0;
    end
    clear_array_access();
    resets = 0;
    for (int c = 0; c < COV_COUNT; c++) covered[c] = 0;
    reset_model();
    apb_req      = '0;
    client_req   = '0;
    phase_left   = 0;
    reset_cycles = 3;

    // A falling edge before the first clock edge resets the flops
    #0.2 rst_n = 1'b0;

    repeat (CYCLES) @(posedge clk);
    @(negedge clk);

    for (int c = 0; c < COV_COUNT; c++) begin
      $display("  %-26s %0d", cover_e'(c), covered[c]);
      if (covered[c] == 0) begin
        $display("ERROR: case %s never reached", cover_e'(c));
        missing = 1'b1;
      end
    end
    $display("cycles %0d, errors %0d", cycle, errors);
    if (errors == 0 && !missing) begin
      $display("PASS amb_mem");
    end else begin
      $display("FAIL amb_mem");
      $fatal(1);
    end
    $finish;
  end

endmodule
