// ============================================================================
// amb_cut_flow_logic.sv : CUT logic with test points for the fault flow
// ============================================================================

// The observe cells and the test-point enables become flops of the netlist,
// so that kyupy sees one state vector. The enables are pseudo-primary inputs
// that the flow sets per pattern, and their next state is their own value.

module amb_cut_flow_logic #(
    parameter  int unsigned              LANES     = 12,
    parameter  int unsigned              TP_CTRL   = 16,
    parameter  int unsigned              TP_OBS    = 16,
    parameter  logic        [255:0][7:0] CTRL_SITE = '0,
    parameter  logic        [255:0]      CTRL_ONE  = '0,
    parameter  logic        [255:0][7:0] OBS_SITE  = '0,
    localparam int unsigned              RAM_W     = 32,
    localparam int unsigned              FLOPS     = LANES * 235 + 96,
    localparam int unsigned              STATE     = FLOPS + 2 * TP_OBS + TP_CTRL
) (
    input  logic [STATE-1:0] state_i,
    input  logic [RAM_W-1:0] ram_data_i,
    output logic [STATE-1:0] next_o
);

  // ==========================================================================
  // State vector fields
  // ==========================================================================

  localparam int unsigned ObserveFirst = FLOPS;
  localparam int unsigned CtrlEnFirst = FLOPS + TP_OBS;
  localparam int unsigned ObserveEnFirst = FLOPS + TP_OBS + TP_CTRL;

  logic [ FLOPS-1:0] cut_next;
  logic [TP_OBS-1:0] observed;
  logic [TP_OBS-1:0] observe_cell;
  logic [TP_OBS-1:0] observe_en;

  assign observe_cell = state_i[ObserveFirst+:TP_OBS];
  assign observe_en   = state_i[ObserveEnFirst+:TP_OBS];

  amb_cut_logic #(
      .LANES    (LANES),
      .TP_CTRL  (TP_CTRL),
      .TP_OBS   (TP_OBS),
      .CTRL_SITE(CTRL_SITE),
      .CTRL_ONE (CTRL_ONE),
      .OBS_SITE (OBS_SITE)
  ) u_logic (
      .state_i     (state_i[FLOPS-1:0]),
      .ram_data_i  (ram_data_i),
      .tp_ctrl_en_i(state_i[CtrlEnFirst+:TP_CTRL]),
      .next_o      (cut_next),
      .tp_obs_o    (observed)
  );

  // ==========================================================================
  // Next state
  // ==========================================================================

  // A disabled observe cell keeps its value
  assign next_o = {
    state_i[STATE-1:CtrlEnFirst], (observe_en & observed) | (~observe_en & observe_cell), cut_next
  };

endmodule
