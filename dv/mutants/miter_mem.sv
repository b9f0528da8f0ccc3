// ============================================================================
// miter_mem.sv : original and mutated amb_mem side by side
// ============================================================================

`include "miter.svh"

module miter_mem
  import amb_pkg::*;
#(
  parameter int unsigned STORE_WORDS = 512
) (
  input logic                         clk_i,
  input logic                         rst_ni,
  input apb_store_req_t               apb_store_req_i,
  input bank_req_t      [CLIENTS-1:0] client_req_i
);

  localparam int unsigned LANES = 2;
  localparam int unsigned LANE_W = STORE_DW / LANES;

  apb_store_rsp_t               apb_store_rsp [2];
  bank_rsp_t      [CLIENTS-1:0] client_rsp    [2];

`define MITER_PARAMS \
    .STORE_WORDS(STORE_WORDS)

`define MITER_PORTS(COPY) \
    .clk_i          (clk_i), \
    .rst_ni         (rst_ni), \
    .apb_store_req_i(apb_store_req_i), \
    .apb_store_rsp_o(apb_store_rsp[COPY]), \
    .client_req_i   (client_req_i), \
    .client_rsp_o   (client_rsp[COPY])

  `MITER_PAIR(amb_mem)

  // ==========================================================================
  // Same store in both copies
  // ==========================================================================

  // The first cycle is in reset, and the watched words start equal there.
  // Before any reset the copies may already write different words.
  logic first_q = 1'b1;

  always_ff @(posedge clk_i) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_ni);
  end

  logic [BANKS-1:0][LANES-1:0] answered;

`define MITER_MACRO(COPY, b, l) COPY.g_bank[b].g_lane[l].u_sram.g_macro[0].u_macro

  for (genvar b = 0; b < BANKS; b++) begin : g_bank
    for (genvar l = 0; l < LANES; l++) begin : g_lane
      always_comb begin
        assume (`MITER_MACRO(u_original, b, l).watch_row_q ==
                `MITER_MACRO(u_mutant, b, l).watch_row_q);
        if (first_q) begin
          assume (`MITER_MACRO(u_original, b, l).word_q == `MITER_MACRO(u_mutant, b, l).word_q);
        end
      end

      // The original's macro output holds the watched word
      assign answered[b][l] = `MITER_MACRO(u_original, b, l).answer_q;
    end
  end

`undef MITER_MACRO

  // ==========================================================================
  // Equal answers from the first reset on
  // ==========================================================================

  // Handshakes and the APB error are compared in every cycle, except that
  // an APB read answered with another word than the watched one is left
  // out. Read data is compared where the store answers with the watched
  // word, because no reader takes it in any other cycle.
  logic apb_read;
  logic apb_bank;
  logic apb_lane;

  assign apb_read = u_original.apb_ready_read_q;
  assign apb_bank = u_original.apb_ready_bank_q;
  assign apb_lane = u_original.apb_ready_lane_q;

  `MITER_RESET_SEEN

  always_comb begin
    if (reset_seen) begin
      assert (apb_store_rsp[0].ready == apb_store_rsp[1].ready);
      if (!(apb_store_rsp[0].ready && apb_read) || answered[apb_bank][apb_lane]) begin
        assert (apb_store_rsp[0].error == apb_store_rsp[1].error);
      end
      if (apb_store_rsp[0].ready && apb_read && answered[apb_bank][apb_lane]) begin
        assert (apb_store_rsp[0].rdata == apb_store_rsp[1].rdata);
      end
      for (int c = 0; c < CLIENTS; c++) begin
        for (int b = 0; b < BANKS; b++) begin
          assert (client_rsp[0][c][b].gnt == client_rsp[1][c][b].gnt);
          assert (client_rsp[0][c][b].rvalid == client_rsp[1][c][b].rvalid);
          for (int l = 0; l < LANES; l++) begin
            if (client_rsp[0][c][b].rvalid && answered[b][l]) begin
              assert (client_rsp[0][c][b].rdata[l*LANE_W+:LANE_W] ==
                      client_rsp[1][c][b].rdata[l*LANE_W+:LANE_W]);
              assert (client_rsp[0][c][b].rpar[l*LANE_PW+:LANE_PW] ==
                      client_rsp[1][c][b].rpar[l*LANE_PW+:LANE_PW]);
            end
          end
        end
      end
    end
  end

endmodule

`undef MITER_PARAMS
`undef MITER_PORTS
