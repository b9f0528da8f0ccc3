// ============================================================================
// amb_tp_fv.sv : formal harness of the test-point enables
// ============================================================================

module amb_tp_fv
  import amb_pkg::*;
#(
  parameter int unsigned PHASES  = 3,
  parameter int unsigned TP_CTRL = 2,
  parameter int unsigned TP_OBS  = 3,
  // Pattern numbers of sessions of up to 16 patterns
  parameter int unsigned COUNT_BITS = 5
) (
  input logic                                  clk_i,
  input logic [TP_PHASE_W-1:0]                 phases_i,
  input logic [MAX_PHASES-1:0][ COUNT_BITS-1:0] start_i,
  input logic [MAX_PHASES-1:0][    MAX_TP-1:0] ctrl_i,
  input logic [MAX_PHASES-1:0][    MAX_TP-1:0] obs_i,
  input logic                                  topup_i,
  input logic [ COUNT_BITS-1:0]                total_i,
  input logic                                  test_mode_next_i,
  input logic                                  session_start_i,
  input logic                                  load_i,
  input logic                                  tick_i,
  input logic                                  warmup_i,
  input logic                                  abort_i,
  input logic                                  reseed_i,
  input logic                                  interval_end_i
);

  localparam int unsigned MAX_TOTAL = 16;
  localparam int unsigned ENABLES = TP_CTRL + TP_OBS;

  // ==========================================================================
  // Reset and configuration
  // ==========================================================================

  logic init_q = 1'b1;
  logic rst_n;

  always_ff @(posedge clk_i) init_q <= 1'b0;
  assign rst_n = !init_q;

  // The phases of the build and the mask bits of the build are held like a
  // shadow copy. Entries above PHASES and mask bits above TP_CTRL and TP_OBS
  // are left free in every cycle, so the unit must never read them.
  typedef struct packed {
    logic [TP_PHASE_W-1:0]                  phases;
    logic [PHASES-1:0][COUNT_BITS-1:0]      start;
    logic [PHASES-1:0][TP_CTRL-1:0]         ctrl;
    logic [PHASES-1:0][TP_OBS-1:0]          obs;
    logic                                   topup;
    logic [COUNT_BITS-1:0]                  total;
  } table_t;

  table_t table_now;
  table_t table_q;
  cfg_t   cfg;

  always_comb begin
    table_now.phases = phases_i;
    table_now.topup  = topup_i;
    table_now.total  = total_i;
    for (int unsigned j = 0; j < PHASES; j++) begin
      table_now.start[j] = start_i[j];
      table_now.ctrl[j]  = ctrl_i[j][TP_CTRL-1:0];
      table_now.obs[j]   = obs_i[j][TP_OBS-1:0];
    end
  end

  always_comb begin
    cfg       = '0;
    cfg.topup = topup_i;
    cfg.tp.phases = phases_i;
    cfg.tp.ctrl   = ctrl_i;
    cfg.tp.obs    = obs_i;
    for (int unsigned j = 0; j < MAX_PHASES; j++) begin
      cfg.tp.start[j] = PATTERN_W'(start_i[j]);
    end
  end

  // A table that passes check 22, with P from 1 to 16
  always_comb begin
    assume (total_i >= COUNT_BITS'(1) && total_i <= COUNT_BITS'(MAX_TOTAL));
    assume (phases_i >= TP_PHASE_W'(1) && phases_i <= TP_PHASE_W'(PHASES));
    assume (start_i[0] == '0);
    for (int unsigned j = 1; j < PHASES; j++) begin
      if (TP_PHASE_W'(j) < phases_i) begin
        assume (start_i[j-1] < start_i[j] && start_i[j] < total_i);
      end
    end
  end

  // ==========================================================================
  // Sequencer
  // ==========================================================================

  // Loads are issued one at a time. The next load waits for the first
  // shifting tick of the one before, and ticks come from the cycle after a
  // load is issued. Warm-up ticks come only before that first tick of a
  // top-up load, and the final unload has none.
  logic                  test_mode_q;
  logic                  session_q;
  logic                  issued_q;
  logic                  waiting_q;
  logic                  final_q;
  logic                  done_q;
  logic [COUNT_BITS-1:0] next_pattern_q;
  logic [COUNT_BITS-1:0] pattern_q;
  logic                  load_start;
  logic                  final_load;
  logic                  ending;
  logic                  first_tick;

  assign ending     = abort_i || !test_mode_next_i;
  assign final_load = next_pattern_q == table_q.total;
  assign load_start = load_i && session_q && !session_start_i && !ending && !done_q && !waiting_q;
  assign first_tick = waiting_q && tick_i && !warmup_i;

  always_comb begin
    if (rst_n) begin
      if (session_start_i) assume (test_mode_q && !ending && !session_q);
      if (tick_i) assume (session_q && issued_q && !ending);
      if (warmup_i) assume (tick_i && waiting_q && table_q.topup);
      // A new shadow copy is taken only between sessions
      if (session_q || test_mode_q) assume (table_now == table_q);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      test_mode_q    <= 1'b0;
      session_q      <= 1'b0;
      issued_q       <= 1'b0;
      waiting_q      <= 1'b0;
      final_q        <= 1'b0;
      done_q         <= 1'b0;
      next_pattern_q <= '0;
      pattern_q      <= '0;
      table_q        <= table_now;
    end else begin
      test_mode_q <= test_mode_next_i;
      table_q     <= table_now;

      if (session_start_i) begin
        session_q      <= 1'b1;
        issued_q       <= 1'b0;
        waiting_q      <= 1'b0;
        final_q        <= 1'b0;
        done_q         <= 1'b0;
        next_pattern_q <= '0;
      end else if (ending) begin
        session_q <= 1'b0;
        issued_q  <= 1'b0;
        waiting_q <= 1'b0;
      end else if (load_start) begin
        issued_q       <= 1'b1;
        waiting_q      <= !final_load;
        final_q        <= final_load;
        done_q         <= final_load;
        pattern_q      <= next_pattern_q;
        next_pattern_q <= next_pattern_q + 1'b1;
      end else if (first_tick) begin
        waiting_q <= 1'b0;
      end
    end
  end

  load_ctl_t load_ctl;
  tick_t     tick;

  always_comb begin
    load_ctl              = '0;
    load_ctl.load_start   = load_start;
    load_ctl.pattern      = PATTERN_W'(load_start ? next_pattern_q : pattern_q);
    load_ctl.first_load   = load_start ? (next_pattern_q == '0) : (issued_q && pattern_q == '0);
    load_ctl.final_unload = load_start ? final_load : final_q;
    load_ctl.reseed       = reseed_i;
    load_ctl.interval_end = interval_end_i;
    load_ctl.session_start = session_start_i;
    tick        = '0;
    tick.tick   = tick_i;
    tick.warmup = warmup_i;
  end

  // ==========================================================================
  // Unit
  // ==========================================================================

  logic [TP_CTRL-1:0] ctrl_en;
  logic [ TP_OBS-1:0] obs_en;

  amb_tp #(
    .PHASES (PHASES),
    .TP_CTRL(TP_CTRL),
    .TP_OBS (TP_OBS)
  ) u_tp (
    .clk_i           (clk_i),
    .rst_ni          (rst_n),
    .cfg_i           (cfg),
    .load_ctl_i      (load_ctl),
    .tick_i          (tick),
    .abort_i         (abort_i),
    .test_mode_next_i(test_mode_next_i),
    .tp_ctrl_en_o    (ctrl_en),
    .tp_obs_en_o     (obs_en)
  );

  // ==========================================================================
  // Reference
  // ==========================================================================

  // Phase of a pattern by parallel compares: the last phase in use whose
  // start is at or below it, phase 0 in a top-up session
  function automatic int unsigned phase_of(table_t settings, logic [COUNT_BITS-1:0] pattern);
    int unsigned phase;
    phase = 0;
    for (int unsigned j = 1; j < PHASES; j++) begin
      if (TP_PHASE_W'(j) < settings.phases && settings.start[j] <= pattern) phase = j;
    end
    return settings.topup ? 0 : phase;
  endfunction

  logic [ENABLES-1:0] expected_q;
  logic [ENABLES-1:0] enables;
  logic [ENABLES-1:0] enables_q;
  logic               switch_due_q;
  logic               masks_match;
  int unsigned        phase_now;

  assign enables   = {ctrl_en, obs_en};
  assign phase_now = phase_of(table_q, pattern_q);

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      expected_q   <= '0;
      enables_q    <= '0;
      switch_due_q <= 1'b0;
    end else begin
      if (ending) begin
        expected_q <= '0;
      end else if (first_tick) begin
        expected_q <= {table_q.ctrl[phase_now], table_q.obs[phase_now]};
      end
      enables_q    <= enables;
      switch_due_q <= first_tick || abort_i || (test_mode_q && !test_mode_next_i);
    end
  end

  // Zero, or the pair of masks of one phase in use
  always_comb begin
    masks_match = enables == '0;
    for (int unsigned j = 0; j < PHASES; j++) begin
      if (TP_PHASE_W'(j) < table_q.phases && enables == {table_q.ctrl[j], table_q.obs[j]}) begin
        masks_match = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================

`ifdef CHECK_ENABLES_FOLLOW_TABLE
  enables_follow_table : assert property (@(posedge clk_i) !rst_n || enables == expected_q);
`endif

`ifdef CHECK_SWITCH_RULE
  switch_rule :
  assert property (@(posedge clk_i)
      !rst_n || ((test_mode_q || enables == '0) && (enables == enables_q || switch_due_q) &&
                 masks_match));
`endif

endmodule
