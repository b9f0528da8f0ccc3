// ============================================================================
// miter_seq_loop.sv : original and mutated amb_seq_loop side by side
// ============================================================================

`include "miter.svh"

module miter_seq_loop
  import amb_pkg::*;
#(
  parameter bit SEQ_ORDER = 1'b0
) (
  input logic clk_i,
  input logic rst_ni,
  input cfg_t cfg_i,
  input logic clear_i,
  input logic begin_i,
  input logic run_i,
  input logic stop_i,
  input logic abort_i,
  input logic prpg_ready_i,
  input logic xmask_ready_i,
  input logic       word_ready_i,
  input logic [3:0] word_count_i,
  input logic       sig_room_i,
  input logic                replay_i,
  input logic [PREFIX_W-1:0] prefix_i
);

  localparam int unsigned CHAINS = 8;
  localparam int unsigned PRPG_W = 24;
  localparam int unsigned SE_PIPE = 2;

  load_ctl_t load_ctl [2];
  load_ctl_t port_ctl [2];
  tick_t     tick     [2];
  logic      issued   [2];
  logic      close    [2];
  logic      slot_end [2];
  logic      held     [2];
  logic      rest     [2];

`define MITER_PARAMS \
    .CHAINS (CHAINS), \
    .PRPG_W (PRPG_W), \
    .SE_PIPE(SE_PIPE)

`define MITER_PORTS(COPY) \
    .clk_i        (clk_i), \
    .rst_ni       (rst_ni), \
    .cfg_i        (cfg_i), \
    .clear_i      (clear_i), \
    .begin_i      (begin_i), \
    .run_i        (run_i), \
    .stop_i       (stop_i), \
    .abort_i      (abort_i), \
    .prpg_ready_i (prpg_ready_i), \
    .xmask_ready_i(xmask_ready_i), \
    .word_ready_i (word_ready_i), \
    .word_count_i (word_count_i), \
    .sig_room_i   (sig_room_i), \
    .replay_i     (replay_i), \
    .prefix_i     (prefix_i), \
    .load_ctl_o   (load_ctl[COPY]), \
    .port_ctl_o   (port_ctl[COPY]), \
    .port_tick_o  (tick[COPY]), \
    .issued_o     (issued[COPY]), \
    .close_o      (close[COPY]), \
    .slot_end_o   (slot_end[COPY]), \
    .held_o       (held[COPY]), \
    .rest_o       (rest[COPY])

  `MITER_PAIR(amb_seq_loop)

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  `MITER_RESET_SEEN

  always_comb begin
    if (reset_seen) begin
      assert (load_ctl[0] == load_ctl[1]);
      assert (port_ctl[0] == port_ctl[1]);
      assert (tick[0] == tick[1]);
      assert (issued[0] == issued[1]);
      assert (close[0] == close[1]);
      assert (slot_end[0] == slot_end[1]);
      assert (held[0] == held[1]);
      assert (rest[0] == rest[1]);
    end
  end

  // ==========================================================================
  // Load order of the sequencer
  // ==========================================================================

  // amb_seq raises run_i only while issued_o is set, and a load is issued
  // only after begin_i, so nothing runs between a reset and the first session
  if (SEQ_ORDER) begin : g_seq_order
    always_comb begin
      if (rst_ni) assume (!run_i || issued[0]);
    end
  end

endmodule

`undef MITER_PARAMS
`undef MITER_PORTS
