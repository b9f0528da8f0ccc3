// ============================================================================
// amb_mem_fv.sv : formal harness of the store parity check
// ============================================================================

module amb_mem_fv
  import amb_pkg::*;
#(
  parameter int unsigned STORE_WORDS = 512
) (
  input logic                         clk_i,
  input apb_store_req_t               apb_store_req_i,
  input bank_req_t      [CLIENTS-1:0] client_req_i
);

  localparam int unsigned BANK_DEPTH = STORE_WORDS / BANKS;
  localparam int unsigned LANES = 2;

  // Watched word status
  localparam logic [1:0] UNKNOWN = 2'd0;
  localparam logic [1:0] CLEAN = 2'd1;
  localparam logic [1:0] UPSET_ONCE = 2'd2;

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // ==========================================================================
  // Unit
  // ==========================================================================

  apb_store_rsp_t               apb_store_rsp;
  bank_rsp_t      [CLIENTS-1:0] client_rsp;

  amb_mem #(
    .STORE_WORDS(STORE_WORDS)
  ) u_mem (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .apb_store_req_i(apb_store_req_i),
    .apb_store_rsp_o(apb_store_rsp),
    .client_req_i   (client_req_i),
    .client_rsp_o   (client_rsp)
  );

  // ==========================================================================
  // Requests
  // ==========================================================================

  // Requests hold until granted or answered and stay inside the store, as
  // the register side and the store clients do. Nothing requests in reset.
  logic                           apb_pending_q;
  apb_store_req_t                 apb_last_q;
  logic           [CLIENTS-1:0][BANKS-1:0] client_pending_q;
  bank_req_t      [CLIENTS-1:0]            client_last_q;

  always_ff @(posedge clk_i) begin
    apb_pending_q <= apb_store_req_i.valid && !apb_store_rsp.ready;
    apb_last_q    <= apb_store_req_i;
    client_last_q <= client_req_i;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        client_pending_q[c][b] <= client_req_i[c][b].valid && !client_rsp[c][b].gnt;
      end
    end
  end

  always_comb begin
    assume (32'(apb_store_req_i.addr) < 2 * STORE_WORDS);
    if (!rst_n) assume (!apb_store_req_i.valid);
    if (rst_n && apb_pending_q) assume (apb_store_req_i == apb_last_q);
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        assume (32'(client_req_i[c][b].addr) < BANK_DEPTH);
        if (!rst_n) assume (!client_req_i[c][b].valid);
        if (rst_n && client_pending_q[c][b]) assume (client_req_i[c][b] == client_last_q[c][b]);
      end
    end
  end

  // ==========================================================================
  // Watched words
  // ==========================================================================

  // One bit, or two adjacent bits of the 34-bit macro word
  function automatic logic simple_upset(logic [33:0] mask);
    logic [33:0] lowest;
    lowest = mask & (~mask + 34'd1);
    return mask != '0 && (mask == lowest || mask == (lowest | (lowest << 1)));
  endfunction

  function automatic logic codeword(logic [33:0] word);
    return word[33:32] == lane_parity(word[31:0]);
  endfunction

  // Each macro has a watched row of its own. Its word is clean once a write
  // without injection has stored it, and upset once after one simple upset
  // of a clean word. The macro takes an access one cycle after its grant, and
  // status is taken there and lines up with the answer one cycle later.
  logic [BANKS-1:0][LANES-1:0][1:0] status_q;
  logic [BANKS-1:0][LANES-1:0][1:0] answer_status_q;
  logic [BANKS-1:0][LANES-1:0]      status_held;

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    logic client_access;
    logic clean_write;

    always_comb begin
      client_access = 1'b0;
      for (int unsigned c = 0; c < CLIENTS; c++) begin
        client_access = client_access || client_rsp[c][b].gnt;
      end
    end

    // Client writes carry no injection, APB writes carry their own
    logic clean_write_q;

    assign clean_write = client_access || apb_store_req_i.inject == '0;

    always_ff @(posedge clk_i) clean_write_q <= clean_write;

    for (genvar l = 0; l < LANES; l++) begin : g_lane
      logic        write_watched;
      logic        read_watched;
      logic        upset_applied;
      logic [33:0] upset_mask;
      logic [33:0] word;

      assign write_watched = u_mem.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro.write_watched;
      assign read_watched  = u_mem.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro.read_watched;
      assign upset_applied = u_mem.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro.upset_applied;
      assign upset_mask    = u_mem.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro.upset_mask;
      assign word          = u_mem.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro.word_q;

      always_ff @(posedge clk_i) begin
        if (init_q) begin
          status_q[b][l] <= UNKNOWN;
        end else if (write_watched) begin
          status_q[b][l] <= clean_write_q ? CLEAN : UNKNOWN;
        end else if (upset_applied) begin
          status_q[b][l] <= (status_q[b][l] == CLEAN && simple_upset(upset_mask)) ?
              UPSET_ONCE : UNKNOWN;
        end
        answer_status_q[b][l] <= read_watched ? status_q[b][l] : UNKNOWN;
      end

      assign status_held[b][l] =
          (status_q[b][l] != CLEAN || codeword(word)) &&
          (status_q[b][l] != UPSET_ONCE || !codeword(word)) &&
          status_q[b][l] != 2'd3;
    end
  end

  // ==========================================================================
  // Answers
  // ==========================================================================

  logic       port_read;
  logic [1:0] port_status;
  logic       upset_missed;
  logic       clean_flagged;

  assign port_read   = apb_store_rsp.ready && !apb_store_req_i.write;
  assign port_status = answer_status_q[apb_store_req_i.addr[1]][apb_store_req_i.addr[0]];

  // Clients see a failing lane through the parity bits returned with it
  always_comb begin
    upset_missed  = port_read && port_status == UPSET_ONCE && !apb_store_rsp.error;
    clean_flagged = port_read && port_status == CLEAN && apb_store_rsp.error;
    for (int unsigned c = 0; c < CLIENTS; c++) begin
      for (int unsigned b = 0; b < BANKS; b++) begin
        for (int unsigned l = 0; l < LANES; l++) begin
          logic [33:0] answer;
          answer = {client_rsp[c][b].rpar[2*l+:2], client_rsp[c][b].rdata[32*l+:32]};
          if (client_rsp[c][b].rvalid) begin
            upset_missed  = upset_missed || (answer_status_q[b][l] == UPSET_ONCE && codeword(answer));
            clean_flagged = clean_flagged || (answer_status_q[b][l] == CLEAN && !codeword(answer));
          end
        end
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifndef FORMAL_NO_STEPS
  // The status of every watched word matches its stored bits, which makes
  // the proofs inductive
  step_status_held : assert property (@(posedge clk_i) !rst_n || status_held == '1);
`endif

`ifdef CHECK_UPSET_FLAGGED
  upset_flagged : assert property (@(posedge clk_i) !rst_n || !upset_missed);
`endif

`ifdef CHECK_WRITTEN_NOT_FLAGGED
  written_not_flagged : assert property (@(posedge clk_i) !rst_n || !clean_flagged);
`endif

endmodule
