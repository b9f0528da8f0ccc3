// ============================================================================
// amb_mem.sv : two-bank seed, mask and signature store
// ============================================================================

`include "amb_assert.svh"

module amb_mem
  import amb_pkg::*;
#(
  parameter int unsigned STORE_WORDS = 512
) (
  input logic clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB window, one 32-bit lane per access
  input  apb_store_req_t apb_store_req_i,
  output apb_store_rsp_t apb_store_rsp_o,

  // Sequencer-side clients, index order is priority order
  input  bank_req_t [CLIENTS-1:0] client_req_i,
  output bank_rsp_t [CLIENTS-1:0] client_rsp_o
);

  if (STORE_WORDS != 512 && STORE_WORDS != 1024 && STORE_WORDS != 2048 && STORE_WORDS != 4096)
  begin : g_bad_store
    $error("STORE_WORDS must be 512, 1024, 2048 or 4096");
  end

  localparam int unsigned BANK_DEPTH = STORE_WORDS / BANKS;
  localparam int unsigned BANK_ADDR = $clog2(BANK_DEPTH);
  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_W = STORE_DW / LANES;
  localparam int unsigned STORED_W = LANE_W + LANE_PW;
  localparam int unsigned APB_WAIT = 3;

  // ==========================================================================
  // APB request
  // ==========================================================================

  // The lane index is word * 2 + lane, and the word's low bit picks the bank
  logic                 apb_lane;
  logic                 apb_bank;
  logic [BANK_ADDR-1:0] apb_bank_addr;
  logic                 apb_waiting;
  logic                 apb_active_q;
  logic [    BANKS-1:0] apb_gnt;
  logic                 apb_issue_q;
  logic                 apb_lane_q;
  logic                 apb_bank_q;
  logic                 apb_ready_q;
  logic                 apb_ready_lane_q;
  logic                 apb_ready_bank_q;
  logic                 apb_read_q;
  logic                 apb_ready_read_q;
  logic [  LANE_PW-1:0] apb_wparity;

  assign apb_lane      = apb_store_req_i.addr[0];
  assign apb_bank      = apb_store_req_i.addr[1];
  assign apb_bank_addr = apb_store_req_i.addr[2+:BANK_ADDR];
  assign apb_waiting   = apb_store_req_i.valid && !apb_active_q;

  // Port writes may go in with a parity bit inverted on request
  assign apb_wparity   = lane_parity(apb_store_req_i.wdata) ^ apb_store_req_i.inject;

  // ==========================================================================
  // Banks
  // ==========================================================================

  logic [BANKS-1:0][STORE_DW-1:0] bank_rdata;
  logic [BANKS-1:0][STORE_PW-1:0] bank_rpar;
  logic [BANKS-1:0][   LANES-1:0] lane_fail;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank

    // Arbitration
    logic [CLIENTS-1:0] client_valid;
    logic [CLIENTS-1:0] client_gnt;
    logic               apb_valid;

    for (genvar c = 0; c < CLIENTS; c++) begin : g_valid
      assign client_valid[c] = client_req_i[c][b].valid;
    end

    assign apb_valid = apb_waiting && apb_bank == 1'(b);

    amb_mem_arb #(
      .REQUESTERS(CLIENTS),
      .APB_WAIT  (APB_WAIT)
    ) u_arb (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .client_valid_i(client_valid),
      .apb_valid_i   (apb_valid),
      .client_gnt_o  (client_gnt),
      .apb_gnt_o     (apb_gnt[b])
    );

    // Access select
    logic                 access;
    logic                 write;
    logic [BANK_ADDR-1:0] addr;
    logic [ STORE_DW-1:0] wdata;
    logic [ STORE_PW-1:0] wparity;
    logic [    LANES-1:0] lane_en;

    // The grants are one-hot, so the request fields are ORed under them.
    // Client parity is formed ahead of the grant to keep it off the
    // arbitration path.
    always_comb begin
      access  = apb_gnt[b] || client_gnt != '0;
      write   = apb_gnt[b] && apb_store_req_i.write;
      addr    = apb_gnt[b] ? apb_bank_addr : '0;
      wdata   = apb_gnt[b] ? {apb_store_req_i.wdata, apb_store_req_i.wdata} : '0;
      wparity = apb_gnt[b] ? {apb_wparity, apb_wparity} : '0;
      lane_en = apb_lane ? 2'b10 : 2'b01;
      for (int c = 0; c < CLIENTS; c++) begin
        write   = write || (client_gnt[c] && client_req_i[c][b].write);
        addr    = addr | (client_gnt[c] ? BANK_ADDR'(client_req_i[c][b].addr) : '0);
        wdata   = wdata | (client_gnt[c] ? client_req_i[c][b].wdata : '0);
        wparity = wparity | (client_gnt[c] ? store_parity(client_req_i[c][b].wdata) : '0);
      end
      if (client_gnt != '0) lane_en = '1;
    end

    // Macro inputs, registered in the grant cycle. They have no reset, so a
    // falling rst_ni cannot change them between clock edges, and the macro
    // takes at each edge the access granted in the cycle before or none. In
    // reset every request is cleared, so they load no access at each edge.
    logic [    LANES-1:0]               macro_req_q;
    logic                               macro_we_q;
    logic [BANK_ADDR-1:0]               macro_addr_q;
    logic [    LANES-1:0][STORED_W-1:0] macro_wdata_q;

    always_ff @(posedge clk_i) begin
      macro_req_q  <= access ? lane_en : '0;
      macro_we_q   <= write;
      macro_addr_q <= addr;
    end

    always_ff @(posedge clk_i) begin
      if (write) begin
        for (int l = 0; l < LANES; l++) begin
          macro_wdata_q[l] <= {wparity[l*LANE_PW+:LANE_PW], wdata[l*LANE_W+:LANE_W]};
        end
      end
    end

    // Macro lanes, each word stored as {odd, even, data}. The chip enable is
    // also gated by rst_ni itself, because an edge just after rst_ni falls
    // can load a partly cleared access into the macro inputs, and rst_ni
    // stays low across the next edge.
    logic [LANES-1:0][STORED_W-1:0] lane_rdata;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      amb_sram_sp #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(STORED_W)
      ) u_sram (
        .clk_i  (clk_i),
        .req_i  (macro_req_q[l] && rst_ni),
        .we_i   (macro_we_q),
        .addr_i (macro_addr_q),
        .wdata_i(macro_wdata_q[l]),
        .rdata_o(lane_rdata[l])
      );
    end

    // Read pipeline: macro access one cycle after the grant and its output in
    // the next. That output is passed on in the cycle it is fresh and held
    // in a register after it.
    logic [CLIENTS-1:0]               read_q;
    logic [  LANES-1:0]               lane_read_q;
    logic [CLIENTS-1:0]               rvalid_q;
    logic [  LANES-1:0]               lane_fresh_q;
    logic [  LANES-1:0][STORED_W-1:0] lane_held_q;
    logic [  LANES-1:0][STORED_W-1:0] lane_out;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q       <= '0;
        lane_read_q  <= '0;
        rvalid_q     <= '0;
        lane_fresh_q <= '0;
      end else begin
        read_q       <= write ? '0 : client_gnt;
        lane_read_q  <= (access && !write) ? lane_en : '0;
        rvalid_q     <= read_q;
        lane_fresh_q <= lane_read_q;
      end
    end

    for (genvar l = 0; l < LANES; l++) begin : g_rdata
      logic [ LANE_W-1:0] read_data;
      logic [LANE_PW-1:0] read_parity;

      always_ff @(posedge clk_i) begin
        if (lane_fresh_q[l]) lane_held_q[l] <= lane_rdata[l];
      end

      assign lane_out[l]                      = lane_fresh_q[l] ? lane_rdata[l] : lane_held_q[l];
      assign {read_parity, read_data}         = lane_out[l];
      assign bank_rdata[b][l*LANE_W+:LANE_W]  = read_data;
      assign bank_rpar[b][l*LANE_PW+:LANE_PW] = read_parity;

      // Port-side check
      assign lane_fail[b][l]                  = lane_parity(read_data) != read_parity;
    end

    for (genvar c = 0; c < CLIENTS; c++) begin : g_rsp
      assign client_rsp_o[c][b].gnt    = client_gnt[c];
      assign client_rsp_o[c][b].rvalid = rvalid_q[c];
      assign client_rsp_o[c][b].rdata  = bank_rdata[b];
      assign client_rsp_o[c][b].rpar   = bank_rpar[b];
    end

    // Client requests hold until granted. The dump client drops an ungranted
    // write in the cycle in which dumps are blocked, so it may only withdraw.
    for (genvar c = 0; c < CLIENTS; c++) begin : g_hold_check
      if (c == CLIENT_DUMP) begin : g_withdraw
        `AMB_ASSERT(client_request_held,
                    client_req_i[c][b].valid && !client_gnt[c]
                    |=> !client_req_i[c][b].valid || $stable(
                        client_req_i[c][b]
                    ))
      end else begin : g_hold
        `AMB_ASSERT(client_request_held,
                    client_req_i[c][b].valid && !client_gnt[c]
                    |=> client_req_i[c][b].valid && $stable(
                        client_req_i[c][b]
                    ))
      end
      `AMB_ASSERT(client_address_in_range,
                  client_req_i[c][b].valid |-> 32'(client_req_i[c][b].addr) < BANK_DEPTH)
    end
    `AMB_ASSERT(one_access, $onehot0({client_gnt, apb_gnt[b]}))
    `AMB_ASSERT(read_answer_fresh, rvalid_q != '0 |-> lane_fresh_q == '1)
    `AMB_ASSERT(apb_answer_fresh,
                apb_ready_read_q && apb_ready_bank_q == 1'(b) |-> lane_fresh_q[apb_ready_lane_q])
  end

  // ==========================================================================
  // APB response
  // ==========================================================================

  // Reads and writes both answer two cycles after the grant, and a read
  // carries the check of its lane
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_active_q     <= 1'b0;
      apb_issue_q      <= 1'b0;
      apb_lane_q       <= 1'b0;
      apb_bank_q       <= 1'b0;
      apb_ready_q      <= 1'b0;
      apb_ready_lane_q <= 1'b0;
      apb_ready_bank_q <= 1'b0;
      apb_read_q       <= 1'b0;
      apb_ready_read_q <= 1'b0;
    end else begin
      if (apb_gnt != '0) apb_active_q <= 1'b1;
      else if (apb_ready_q) apb_active_q <= 1'b0;
      apb_issue_q      <= apb_gnt != '0;
      apb_lane_q       <= apb_lane;
      apb_bank_q       <= apb_bank;
      apb_ready_q      <= apb_issue_q;
      apb_ready_lane_q <= apb_lane_q;
      apb_ready_bank_q <= apb_bank_q;
      apb_read_q       <= apb_gnt != '0 && !apb_store_req_i.write;
      apb_ready_read_q <= apb_read_q;
    end
  end

  assign apb_store_rsp_o.ready = apb_ready_q;
  assign apb_store_rsp_o.rdata = apb_ready_lane_q ? bank_rdata[apb_ready_bank_q][STORE_DW-1:LANE_W]
                                                 : bank_rdata[apb_ready_bank_q][LANE_W-1:0];

  assign apb_store_rsp_o.error = apb_ready_read_q && lane_fail[apb_ready_bank_q][apb_ready_lane_q];

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(apb_request_held,
              apb_store_req_i.valid && !apb_store_rsp_o.ready |=> apb_store_req_i.valid && $stable
              (apb_store_req_i))
  `AMB_ASSERT(apb_address_in_range,
              apb_store_req_i.valid |-> 32'(apb_store_req_i.addr) < 2 * STORE_WORDS)
  `AMB_ASSERT(apb_one_grant, $onehot0(apb_gnt) && (apb_gnt != '0 -> apb_waiting))
  `AMB_ASSERT(apb_ready_requested, apb_store_rsp_o.ready |-> apb_store_req_i.valid)
  `AMB_ASSERT_KNOWN(apb_ready_known, apb_store_rsp_o.ready)
  `AMB_ASSERT(apb_error_on_read,
              apb_store_rsp_o.error |-> apb_store_rsp_o.ready && !apb_store_req_i.write)
  `AMB_COVER(both_banks_read, g_bank[0].lane_read_q != '0 && g_bank[1].lane_read_q != '0)

endmodule
