// ============================================================================
// miter_tp.sv : original and mutated amb_tp side by side
// ============================================================================

`include "miter.svh"

module miter_tp
  import amb_pkg::*;
#(
  parameter int unsigned PHASES  = 2,
  parameter int unsigned TP_CTRL = 2,
  parameter int unsigned TP_OBS  = 2
) (
  `MITER_LOOP_INPUTS,
  input logic      abort_i,
  input logic      test_mode_next_i
);

  logic [TP_CTRL-1:0] tp_ctrl_en [2];
  logic [ TP_OBS-1:0] tp_obs_en  [2];

`define MITER_PARAMS \
    .PHASES (PHASES), \
    .TP_CTRL(TP_CTRL), \
    .TP_OBS (TP_OBS)

`define MITER_PORTS(COPY) \
    `MITER_LOOP_PORTS, \
    .abort_i         (abort_i), \
    .test_mode_next_i(test_mode_next_i), \
    .tp_ctrl_en_o    (tp_ctrl_en[COPY]), \
    .tp_obs_en_o     (tp_obs_en[COPY])

  `MITER_PAIR(amb_tp)

  // ==========================================================================
  // Load order of the sequencer
  // ==========================================================================

  // After an abort or the end of test mode, the sequencer gives no shift
  // tick before the first load of the next session. amb_seq asserts this as
  // seq_no_shift_before_load, proved by amb_seq:no_shift_before_load.
  logic loaded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded <= 1'b0;
    end else if (abort_i || !test_mode_next_i) begin
      loaded <= 1'b0;
    end else if (load_ctl_i.load_start) begin
      loaded <= 1'b1;
    end
  end

  always_comb begin
    if (rst_ni) assume (loaded || !tick_i.tick || tick_i.warmup);
  end

  // ==========================================================================
  // Equal outputs from the first reset on
  // ==========================================================================

  `MITER_RESET_SEEN

  always_comb begin
    if (reset_seen) begin
      assert (tp_ctrl_en[0] == tp_ctrl_en[1]);
      assert (tp_obs_en[0] == tp_obs_en[1]);
    end
  end

endmodule

`undef MITER_PARAMS
`undef MITER_PORTS
