// ============================================================================
// amb_cut.sv : scan-chain model of the circuit under test
// ============================================================================

module amb_cut
  import amb_cut_pkg::*;
#(
    parameter  int unsigned           CHAINS            = 256,
    parameter  int unsigned           GROUPS            = 8,
    parameter  amb_pkg::group_first_t GROUP_FIRST_CHAIN = amb_pkg::even_group_first(CHAINS, GROUPS),
    parameter  int unsigned           LANES             = DEFAULT_LANES,
    parameter  int unsigned           SEED              = 1,
    parameter  int unsigned           TP_CTRL           = 16,
    parameter  int unsigned           TP_OBS            = 16,
    localparam int unsigned           FLOPS             = flop_count(LANES)
) (
    input  logic               clk_i,
    input  logic               scan_en_i,
    input  logic [ CHAINS-1:0] scan_in_i,
    output logic [ CHAINS-1:0] scan_out_o,
    input  logic [ CHAINS-1:0] chain_shift_en_i,
    input  logic [ GROUPS-1:0] capture_en_i,
    input  logic [TP_CTRL-1:0] tp_ctrl_en_i = '0,
    input  logic [ TP_OBS-1:0] tp_obs_en_i = '0,
    output logic [ CHAINS-1:0] x_out_o,
    output logic [  FLOPS-1:0] state_o,
    output logic [  FLOPS-1:0] x_flag_o,
    output logic [ TP_OBS-1:0] obs_state_o,
    output logic [ TP_OBS-1:0] obs_x_flag_o
);

  localparam int unsigned FUNCTIONAL = functional_count(LANES);
  localparam int unsigned CELLS = FLOPS + TP_OBS;
  localparam int unsigned OBSERVE_ROOM = observe_room(CHAINS, LANES);
`ifdef AMB_GATE_CUT
  localparam bit GATE_OBSERVE = 1'b1;
`else
  localparam bit GATE_OBSERVE = 1'b0;
`endif

  // ==========================================================================
  // Parameter checks
  // ==========================================================================

  if (CHAINS < 8 || CHAINS > amb_pkg::MAX_CHAINS) begin : gen_chains_check
    $error("amb_cut: CHAINS %0d out of range", CHAINS);
  end
  if (GROUPS < 1 || GROUPS > amb_pkg::MAX_GROUPS) begin : gen_groups_check
    $error("amb_cut: GROUPS %0d out of range", GROUPS);
  end
  if (!amb_pkg::group_first_ok(GROUP_FIRST_CHAIN, CHAINS, GROUPS)) begin : gen_first_check
    $error("amb_cut: GROUP_FIRST_CHAIN is not ascending from chain 0");
  end
  if (FLOPS < CHAINS) begin : gen_size_check
    $error("amb_cut: %0d lanes leave a chain without a cell", LANES);
  end
  if (TP_CTRL < 1 || TP_CTRL > MAX_TP || TP_OBS < 1 || TP_OBS > MAX_TP) begin : gen_tp_check
    $error("amb_cut: TP_CTRL %0d or TP_OBS %0d out of range", TP_CTRL, TP_OBS);
  end
  if (OBSERVE_ROOM < TP_OBS) begin : gen_room_check
    $error("amb_cut: chains shorter than the longest take only %0d observe cells", OBSERVE_ROOM);
  end

  // ==========================================================================
  // Stitching tables
  // ==========================================================================

  // Cells are the flops followed by the observe cells. prev_of is -1 for
  // cell 0 of a chain, which loads from scan_in.
  int unsigned              chain_of   [ CELLS];
  int                       prev_of    [ CELLS];
  int unsigned              last_of    [CHAINS];
  int unsigned              chain_group[CHAINS];

  // The power-up fill and force_state write these flops besides the clock edge
  /* verilator lint_off MULTIDRIVEN */
  logic        [ FLOPS-1:0] flop_q;
  logic        [ FLOPS-1:0] x_q;
  logic        [TP_OBS-1:0] obs_q;
  logic        [TP_OBS-1:0] obs_x_q;
  /* verilator lint_on MULTIDRIVEN */
  logic        [ FLOPS-1:0] next;
  logic        [TP_OBS-1:0] observed;
  ram_word_t                random_q;

  // Power-up state is random and flagged unknown
  initial begin
    int unsigned seed;
    int unsigned flop;
    int          prev;

    for (int unsigned c = 0; c < CHAINS; c++) begin
      chain_group[c] = amb_pkg::group_of(c, GROUP_FIRST_CHAIN, GROUPS);
      prev = -1;
      for (int unsigned i = 0; i < scan_length(CHAINS, LANES, TP_OBS, c); i++) begin
        flop           = scan_cell_flop(CHAINS, LANES, TP_OBS, c, i);
        chain_of[flop] = c;
        prev_of[flop]  = prev;
        prev           = int'(flop);
      end
      last_of[c] = flop;
    end

    seed = SEED;
    void'($value$plusargs("amb_cut_seed=%d", seed));
    random_q = xorshift(seed ^ 32'h9E37_79B9);
    if (random_q == '0) random_q = 32'h1;
    for (int unsigned f = 0; f < FLOPS; f += RAM_W) begin
      random_q = xorshift(random_q);
      for (int unsigned b = 0; b < RAM_W && f + b < FLOPS; b++) flop_q[f+b] = random_q[b];
    end
    for (int unsigned j = 0; j < TP_OBS; j++) obs_q[j] = random_q[j%RAM_W];
    x_q     = '1;
    obs_x_q = '1;

    if ($bits(next) != u_logic.FLOPS) $fatal(1, "amb_cut: amb_cut_logic holds a different layout");
  end

  // ==========================================================================
  // Next state
  // ==========================================================================

  amb_cut_logic #(
      .LANES    (LANES),
      .TP_CTRL  (TP_CTRL),
      .TP_OBS   (TP_OBS),
      .CTRL_SITE(ctrl_sites(LANES, TP_CTRL)),
      .CTRL_ONE (ctrl_ones(LANES, TP_CTRL)),
      .OBS_SITE (obs_sites(LANES, TP_OBS))
  ) u_logic (
      .state_i     (flop_q),
      .ram_data_i  (random_q),
      .tp_ctrl_en_i(tp_ctrl_en_i),
`ifdef AMB_GATE_CUT
      .obs_state_i (obs_q),
      .tp_obs_en_i (tp_obs_en_i),
`endif
      .next_o      (next),
      .tp_obs_o    (observed)
  );

  // ==========================================================================
  // Flops
  // ==========================================================================

  // A plain always block, because the power-up fill and force_state write the
  // same flops. X flags follow amb_cut_ref::capture_flag, and a disabled
  // observe cell keeps its value in a capture. In the gate-level build that
  // hold is the netlist's, so every observe cell loads its netlist next state
  // and a fault on the hold path acts as kyupy has it.
  always @(posedge clk_i) begin : edge_update
    logic [ CELLS-1:0] cell_q;
    logic [ CELLS-1:0] cell_x_q;
    logic [ FLOPS-1:0] flop_d;
    logic [ FLOPS-1:0] x_d;
    logic [TP_OBS-1:0] obs_d;
    logic [TP_OBS-1:0] obs_x_d;
    logic              functional_x;
    logic              shift_value;
    logic              shift_x;

    if (|chain_shift_en_i || |capture_en_i) begin
      functional_x = |x_q[FUNCTIONAL-1:0];
      cell_q = {obs_q, flop_q};
      cell_x_q = {obs_x_q, x_q};
      flop_d = flop_q;
      x_d = x_q;
      obs_d = obs_q;
      obs_x_d = obs_x_q;
      for (int unsigned f = 0; f < CELLS; f++) begin
        if (!(chain_shift_en_i[chain_of[f]] || capture_en_i[chain_group[chain_of[f]]])) continue;

        // Shift
        if (scan_en_i) begin
          shift_value = (prev_of[f] < 0) ? scan_in_i[chain_of[f]] : cell_q[prev_of[f]];
          shift_x = (prev_of[f] < 0) ? 1'b0 : cell_x_q[prev_of[f]];
          if (f < FLOPS) begin
            flop_d[f] = shift_value;
            x_d[f]    = shift_x;
          end else begin
            obs_d[f-FLOPS]   = shift_value;
            obs_x_d[f-FLOPS] = shift_x;
          end

          // Capture
        end else if (f < FUNCTIONAL) begin
          flop_d[f] = next[f];
          x_d[f]    = functional_x;
        end else if (f < FUNCTIONAL + RAM_W) begin
          flop_d[f] = next[f];
          x_d[f]    = 1'b1;
        end else if (f < FLOPS) begin
          flop_d[f] = next[f];
          x_d[f]    = x_q[f-RAM_W];
        end else begin
          if (GATE_OBSERVE || tp_obs_en_i[f-FLOPS]) obs_d[f-FLOPS] = observed[f-FLOPS];
          if (tp_obs_en_i[f-FLOPS]) obs_x_d[f-FLOPS] = functional_x;
        end
      end
      flop_q  <= flop_d;
      x_q     <= x_d;
      obs_q   <= obs_d;
      obs_x_q <= obs_x_d;
    end
    random_q <= xorshift(random_q);
  end

  // Takes effect in the current time step
  task automatic force_state(input logic [FLOPS-1:0] value, input logic [FLOPS-1:0] x_flag);
    flop_q <= value;
    x_q    <= x_flag;
  endtask

  // ==========================================================================
  // Outputs
  // ==========================================================================

  always_comb begin
    for (int unsigned c = 0; c < CHAINS; c++) begin
      scan_out_o[c] = (last_of[c] < FLOPS) ? flop_q[last_of[c]] : obs_q[last_of[c]-FLOPS];
      x_out_o[c]    = (last_of[c] < FLOPS) ? x_q[last_of[c]] : obs_x_q[last_of[c]-FLOPS];
    end
  end

  assign state_o      = flop_q;
  assign x_flag_o     = x_q;
  assign obs_state_o  = obs_q;
  assign obs_x_flag_o = obs_x_q;

endmodule
