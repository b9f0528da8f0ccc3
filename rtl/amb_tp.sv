// ============================================================================
// amb_tp.sv : test-point enables per phase
// ============================================================================

`include "amb_assert.svh"

module amb_tp
  import amb_pkg::*;
#(
  parameter int unsigned PHASES  = 4,
  parameter int unsigned TP_CTRL = 16,
  parameter int unsigned TP_OBS  = 16
) (
  input  logic                    clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic                    rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Shared structs, of which only some fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t                    cfg_i,
  input  load_ctl_t               load_ctl_i,
  input  tick_t                   tick_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                    abort_i,
  input  logic                    test_mode_next_i,
  output logic      [TP_CTRL-1:0] tp_ctrl_en_o,
  output logic      [ TP_OBS-1:0] tp_obs_en_o
);

  if (PHASES < 1 || PHASES > MAX_PHASES) begin : g_bad_phases
    $error("PHASES out of range");
  end
  if (TP_CTRL < 1 || TP_CTRL > MAX_TP || TP_OBS < 1 || TP_OBS > MAX_TP) begin : g_bad_tp
    $error("TP_CTRL or TP_OBS out of range");
  end

  localparam int unsigned PHASE_BITS = (PHASES > 1) ? $clog2(PHASES) : 1;

  // ==========================================================================
  // Phase of the current load
  // ==========================================================================

  // Patterns come one by one and the starts ascend, so the phase only steps
  // to the next one, on the load whose number equals its start. The next
  // start is registered a cycle after the phase changes, and the next load
  // cannot be issued before the first tick of this one.
  logic [PHASE_BITS-1:0] phase_q;
  logic [PHASE_BITS-1:0] phase_d;
  logic [PHASE_BITS-1:0] next_phase;
  logic                  next_used_q;
  logic                  next_used_d;
  logic [ PATTERN_W-1:0] next_start_q;
  logic                  advance;

  assign next_phase = phase_q + 1'b1;
  assign next_used_d = (32'(phase_q) + 1 < PHASES) &&
                       (TP_PHASE_W'(phase_q) + 1'b1 < cfg_i.tp.phases);

  // A top-up session stays in phase 0
  assign advance = load_ctl_i.load_start && !load_ctl_i.first_load && !cfg_i.topup &&
                   next_used_q && (load_ctl_i.pattern == next_start_q);

  always_comb begin
    phase_d = phase_q;
    if (load_ctl_i.load_start && load_ctl_i.first_load) begin
      phase_d = '0;
    end else if (advance) begin
      phase_d = next_phase;
    end
  end

  // ==========================================================================
  // First tick of a load
  // ==========================================================================

  // Warm-up ticks leave the chains stopped, and the final unload keeps the
  // enables of the last pattern
  logic armed_q;
  logic armed_d;
  logic first_tick;

  assign first_tick = armed_q && tick_i.tick && !tick_i.warmup;

  always_comb begin
    armed_d = armed_q;
    if (abort_i || !test_mode_next_i) begin
      armed_d = 1'b0;
    end else if (load_ctl_i.load_start) begin
      armed_d = !load_ctl_i.final_unload;
    end else if (first_tick) begin
      armed_d = 1'b0;
    end
  end

  // ==========================================================================
  // Enables
  // ==========================================================================

  // Loaded from the tick, like the shift enables, so both change at one edge
  logic [TP_CTRL-1:0] ctrl_en_q;
  logic [TP_CTRL-1:0] ctrl_en_d;
  logic [ TP_OBS-1:0] obs_en_q;
  logic [ TP_OBS-1:0] obs_en_d;
  logic [TP_CTRL-1:0] phase_ctrl;
  logic [ TP_OBS-1:0] phase_obs;

  assign phase_ctrl = cfg_i.tp.ctrl[phase_q][TP_CTRL-1:0];
  assign phase_obs  = cfg_i.tp.obs[phase_q][TP_OBS-1:0];

  always_comb begin
    ctrl_en_d = ctrl_en_q;
    obs_en_d  = obs_en_q;
    if (abort_i || !test_mode_next_i) begin
      ctrl_en_d = '0;
      obs_en_d  = '0;
    end else if (first_tick) begin
      ctrl_en_d = phase_ctrl;
      obs_en_d  = phase_obs;
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= '0;
      next_used_q  <= 1'b0;
      next_start_q <= '0;
      armed_q      <= 1'b0;
      ctrl_en_q    <= '0;
      obs_en_q     <= '0;
    end else begin
      phase_q      <= phase_d;
      next_used_q  <= next_used_d;
      next_start_q <= cfg_i.tp.start[next_phase];
      armed_q      <= armed_d;
      ctrl_en_q    <= ctrl_en_d;
      obs_en_q     <= obs_en_d;
    end
  end

  assign tp_ctrl_en_o = ctrl_en_q;
  assign tp_obs_en_o  = obs_en_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned ENABLES = TP_CTRL + TP_OBS;

  logic               test_mode_q;
  logic               switch_due_q;
  logic               table_valid;
  logic               phase_fits;
  logic [TP_CTRL-1:0] used_ctrl;
  logic [ TP_OBS-1:0] used_obs;
  logic [ENABLES-1:0] used_masks;
  logic [ENABLES-1:0] enables;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      test_mode_q  <= 1'b0;
      switch_due_q <= 1'b0;
    end else begin
      test_mode_q  <= test_mode_next_i;
      switch_due_q <= first_tick || abort_i || (test_mode_q && !test_mode_next_i);
    end
  end

  // Check 22 of the start check, which every session has passed
  always_comb begin
    table_valid = cfg_i.tp.phases != '0 && 32'(cfg_i.tp.phases) <= PHASES &&
                  cfg_i.tp.start[0] == '0;
    used_ctrl = '0;
    used_obs = '0;
    for (int unsigned j = 0; j < PHASES; j++) begin
      if (j < 32'(cfg_i.tp.phases)) begin
        used_ctrl = used_ctrl | cfg_i.tp.ctrl[j][TP_CTRL-1:0];
        used_obs  = used_obs | cfg_i.tp.obs[j][TP_OBS-1:0];
        if (j > 0 && cfg_i.tp.start[j-1] >= cfg_i.tp.start[j]) table_valid = 1'b0;
      end
    end
  end

  // The phase holds the load's pattern, and the next phase starts above it
  assign phase_fits = cfg_i.tp.start[phase_q] <= load_ctl_i.pattern &&
                      (!next_used_d || load_ctl_i.pattern < cfg_i.tp.start[next_phase]);
  assign used_masks = {used_ctrl, used_obs};
  assign enables = {tp_ctrl_en_o, tp_obs_en_o};

  `AMB_ASSERT(tp_low_outside_test_mode, !test_mode_q |-> (enables == '0))
  `AMB_ASSERT(tp_switch_at_first_tick, $changed(enables) |-> switch_due_q)
  `AMB_ASSERT(tp_low_after_abort, $past(abort_i) |-> (enables == '0))
  `AMB_ASSERT(tp_within_phase_masks, table_valid |-> ((enables & ~used_masks) == '0))
  `AMB_ASSERT(tp_phase_of_pattern, (first_tick && table_valid && !cfg_i.topup) |-> phase_fits)
  `AMB_ASSERT(tp_topup_phase_zero, (first_tick && cfg_i.topup) |-> (phase_q == '0))
  `AMB_ASSERT_KNOWN(tp_enables_known, enables)

  `AMB_COVER(tp_phase_change_on_reseed, advance && load_ctl_i.reseed)
  `AMB_COVER(tp_phase_change_on_interval_end, advance && load_ctl_i.interval_end)
  `AMB_COVER(tp_abort_with_enables, abort_i && enables != '0)
  `AMB_COVER(tp_topup_enables, first_tick && cfg_i.topup && phase_ctrl != '0)
  for (genvar j = 0; j < PHASES; j++) begin : g_phase_cover
    `AMB_COVER(tp_phase_used, first_tick && !cfg_i.topup && 32'(phase_q) == j)
  end
`endif

endmodule
