// ============================================================================
// amb_occ.sv : scan enable and capture pulse generator
// ============================================================================

`include "amb_assert.svh"

module amb_occ
  import amb_pkg::*;
#(
  parameter int unsigned GROUPS = 8
) (
  input  logic              clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input  logic              rst_ni,
  /* verilator lint_on SYNCASYNCNET */
  // Shared structs, of which only some fields are read here
  /* verilator lint_off UNUSEDSIGNAL */
  input  cfg_t              cfg_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic              scan_on_i,
  input  logic              occ_start_i,
  input  logic              abort_i,
  output logic              scan_en_o,
  output logic [GROUPS-1:0] capture_en_o,
  output logic              occ_done_o
);

  if (GROUPS < 1 || GROUPS > MAX_GROUPS) begin : g_bad_groups
    $error("GROUPS out of range");
  end

  // ==========================================================================
  // Types and state
  // ==========================================================================

  typedef enum logic [2:0] {
    OCC_OFF        = 3'd0,
    OCC_SETTLE_ON  = 3'd1,
    OCC_DONE       = 3'd2,
    OCC_SCAN       = 3'd3,
    OCC_SETTLE_OFF = 3'd4,
    OCC_PULSE      = 3'd5,
    OCC_GAP        = 3'd6,
    OCC_DEAD       = 3'd7
  } occ_state_e;

  // A phase and the cycles left in it after the current one
  typedef struct packed {
    occ_state_e          state;
    logic [NIBBLE_W-1:0] count;
  } occ_step_t;

  localparam logic [NIBBLE_W-1:0] ONE = NIBBLE_W'(1);

  occ_step_t              step_q;
  occ_step_t              step_d;
  logic      [GROUPS-1:0] current_q;
  logic      [GROUPS-1:0] current_d;
  logic      [GROUPS-1:0] remaining_q;
  logic      [GROUPS-1:0] remaining_d;
  logic                   scan_on_q;
  logic                   scan_en_q;
  logic                   scan_en_d;
  logic      [GROUPS-1:0] capture_en_q;
  logic      [GROUPS-1:0] capture_en_d;
  logic                   occ_done_q;
  logic                   occ_done_d;

  // ==========================================================================
  // Group order
  // ==========================================================================

  logic      [GROUPS-1:0] enabled;
  logic      [GROUPS-1:0] first_group;
  logic      [GROUPS-1:0] next_group;

  assign enabled     = cfg_i.group_enable[GROUPS-1:0];
  assign first_group = enabled & (~enabled + GROUPS'(1));
  assign next_group  = remaining_q & (~remaining_q + GROUPS'(1));

  // ==========================================================================
  // Phase entries
  // ==========================================================================

  // Zero-length phases are skipped at entry, so every phase lasts count + 1 cycles
  occ_step_t step_done;
  occ_step_t step_settle_on;
  occ_step_t step_dead;
  occ_step_t step_pulse;
  occ_step_t step_gap;
  occ_step_t step_settle_off;

  always_comb begin
    step_done  = '{state: OCC_DONE, count: '0};
    step_pulse = '{state: OCC_PULSE, count: {{(NIBBLE_W - 1) {1'b0}}, cfg_i.double_pulse}};

    if (cfg_i.settle != '0) begin
      step_settle_on  = '{state: OCC_SETTLE_ON, count: cfg_i.settle - ONE};
      step_settle_off = '{state: OCC_SETTLE_OFF, count: cfg_i.settle - ONE};
    end else begin
      step_settle_on  = step_done;
      step_settle_off = step_pulse;
    end

    if (cfg_i.dead != '0) begin
      step_dead = '{state: OCC_DEAD, count: cfg_i.dead - ONE};
    end else begin
      step_dead = step_settle_on;
    end

    if (cfg_i.gap != '0) begin
      step_gap = '{state: OCC_GAP, count: cfg_i.gap - ONE};
    end else begin
      step_gap = step_pulse;
    end
  end

  // ==========================================================================
  // Window sequencing
  // ==========================================================================

  logic scan_rise;
  assign scan_rise = scan_on_i && !scan_on_q;

  always_comb begin
    step_d      = step_q;
    current_d   = current_q;
    remaining_d = remaining_q;

    unique case (step_q.state)
      OCC_OFF: begin
        if (scan_rise) step_d = step_settle_on;
      end

      OCC_SETTLE_ON: begin
        if (step_q.count == '0) step_d = step_done;
        else step_d.count = step_q.count - ONE;
      end

      OCC_DONE, OCC_SCAN: begin
        step_d.state = OCC_SCAN;
        if (occ_start_i) begin
          step_d      = step_settle_off;
          current_d   = cfg_i.stagger ? first_group : enabled;
          remaining_d = cfg_i.stagger ? (enabled & ~first_group) : '0;
        end
      end

      OCC_SETTLE_OFF: begin
        if (step_q.count == '0) step_d = step_pulse;
        else step_d.count = step_q.count - ONE;
      end

      OCC_PULSE: begin
        if (step_q.count != '0) begin
          step_d.count = step_q.count - ONE;
        end else if (remaining_q != '0) begin
          step_d      = step_gap;
          current_d   = next_group;
          remaining_d = remaining_q & ~next_group;
        end else begin
          step_d = step_dead;
        end
      end

      OCC_GAP: begin
        if (step_q.count == '0) step_d = step_pulse;
        else step_d.count = step_q.count - ONE;
      end

      OCC_DEAD: begin
        if (step_q.count == '0) step_d = step_settle_on;
        else step_d.count = step_q.count - ONE;
      end

      default: step_d = '{state: OCC_OFF, count: '0};
    endcase

    // An abort or a lowered scan_on ends everything at this edge
    if (abort_i || !scan_on_i) begin
      step_d      = '{state: OCC_OFF, count: '0};
      remaining_d = '0;
    end
  end

  // ==========================================================================
  // Registered outputs
  // ==========================================================================

  assign scan_en_d    = step_d.state inside {OCC_SETTLE_ON, OCC_DONE, OCC_SCAN};
  assign capture_en_d = (step_d.state == OCC_PULSE) ? current_d : '0;
  assign occ_done_d   = step_d.state == OCC_DONE;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= '{state: OCC_OFF, count: '0};
      current_q    <= '0;
      remaining_q  <= '0;
      scan_on_q    <= 1'b0;
      scan_en_q    <= 1'b0;
      capture_en_q <= '0;
      occ_done_q   <= 1'b0;
    end else begin
      step_q       <= step_d;
      current_q    <= current_d;
      remaining_q  <= remaining_d;
      scan_on_q    <= scan_on_i;
      scan_en_q    <= scan_en_d;
      capture_en_q <= capture_en_d;
      occ_done_q   <= occ_done_d;
    end
  end

  assign scan_en_o    = scan_en_q;
  assign capture_en_o = capture_en_q;
  assign occ_done_o   = occ_done_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  localparam int unsigned QUIET_W = NIBBLE_W + 1;

  logic [QUIET_W-1:0] scan_quiet_q;
  logic               done_seen_q;
  logic [        1:0] pulse_limit;
  logic               scan_ready;
  logic               staggered_pulse;
  logic               first_of_two;

  assign pulse_limit     = cfg_i.double_pulse ? 2'd2 : 2'd1;
  assign scan_ready      = step_q.state inside {OCC_DONE, OCC_SCAN};
  assign staggered_pulse = step_q.state == OCC_PULSE && cfg_i.stagger;
  assign first_of_two    = step_q.state == OCC_PULSE && step_q.count != '0;

  // Cycles since scan_en_o last changed, zero in the first cycle of a new level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_quiet_q <= '0;
      done_seen_q  <= 1'b0;
    end else begin
      if (scan_en_d != scan_en_q) scan_quiet_q <= '0;
      else if (scan_quiet_q != '1) scan_quiet_q <= scan_quiet_q + QUIET_W'(1);

      if (!scan_en_o) done_seen_q <= 1'b0;
      else if (occ_done_o) done_seen_q <= 1'b1;
    end
  end

  `AMB_ASSERT(capture_only_after_settle,
              (capture_en_o != '0) |-> (!scan_en_o && scan_quiet_q >= QUIET_W'(cfg_i.settle)))
  `AMB_ASSERT(occ_done_once_per_window, occ_done_o |-> (scan_en_o && !done_seen_q))
  `AMB_ASSERT(occ_start_when_ready, (occ_start_i && scan_on_i && !abort_i) |-> scan_ready)
  `AMB_ASSERT(quiet_after_abort, $past(abort_i) |-> (!scan_en_o && capture_en_o == '0 && !occ_done_o))
  `AMB_ASSERT(staggered_group_alone, staggered_pulse |-> $onehot0(current_q))
  `AMB_ASSERT_KNOWN(scan_en_known, scan_en_o)
  `AMB_ASSERT_KNOWN(capture_en_known, capture_en_o)
  `AMB_ASSERT_KNOWN(occ_done_known, occ_done_o)

  for (genvar g = 0; g < GROUPS; g++) begin : g_pulse_check
    logic [1:0] run_q;
    logic       pulsed_q;

    // Consecutive enable cycles before this one, and a finished pulse in this window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        run_q    <= '0;
        pulsed_q <= 1'b0;
      end else begin
        run_q <= (capture_en_o[g] && run_q != 2'd3) ? run_q + 2'd1 : 2'd0;
        if (scan_en_o) pulsed_q <= 1'b0;
        else if (run_q != '0 && !capture_en_o[g]) pulsed_q <= 1'b1;
      end
    end

    `AMB_ASSERT(pulse_not_longer, capture_en_o[g] |-> (run_q < pulse_limit))
    `AMB_ASSERT(
        pulse_not_shorter,
        ($fell(capture_en_o[g]) && !$past(abort_i) && $past(scan_on_i)) |-> (run_q == pulse_limit))
    `AMB_ASSERT(one_pulse_per_window, $rose(capture_en_o[g]) |-> !pulsed_q)
    `AMB_ASSERT(group_enabled, capture_en_o[g] |-> cfg_i.group_enable[g])
  end

  `AMB_COVER(double_pulse_staggered, cfg_i.double_pulse && cfg_i.stagger && step_q.state == OCC_GAP)
  `AMB_COVER(abort_inside_double_pulse, abort_i && first_of_two)
  `AMB_COVER(window_done, occ_done_o && $past(step_q.state == OCC_SETTLE_ON))
`endif

endmodule
