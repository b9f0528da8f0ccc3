// ============================================================================
// amb_cut_logic_gates.sv : gate-level CUT next-state logic with fault hook
// ============================================================================

// This module takes the name of the behavioural amb_cut_logic, so that amb_cut
// picks it up in the gate build. The behavioural module is compiled beside it
// as amb_cut_logic_ref and still provides next_state() for the testbench's
// goldens, which therefore always come from the good machine. Unlike the
// behavioural module, tp_obs_o here is the next state of the observe cells,
// taken from the netlist's hold mux, so that amb_cut needs the cells and their
// enables as two more inputs.
//
// Faults are injected by netlist rewriting: gate_cut.py puts a site on every
// net of the diagnosis table, and fault_site selects one by its table order.
// +FAULT_NET=<site> and +FAULT_VALUE=<0|1> together set the hook for the
// whole run.

/* verilator lint_off DECLFILENAME */
module amb_cut_logic #(
    parameter  int unsigned              LANES      = 12,
    parameter  int unsigned              TP_CTRL    = 16,
    parameter  int unsigned              TP_OBS     = 16,
    parameter  logic        [255:0][7:0] CTRL_SITE  = '0,
    parameter  logic        [255:0]      CTRL_ONE   = '0,
    parameter  logic        [255:0][7:0] OBS_SITE   = '0,
    localparam int unsigned              LANE_FLOPS = 235,
    localparam int unsigned              TOP_FLOPS  = 96,
    localparam int unsigned              RAM_W      = 32,
    localparam int unsigned              FLOPS      = LANES * LANE_FLOPS + TOP_FLOPS,
    localparam int unsigned              STATE      = FLOPS + 2 * TP_OBS + TP_CTRL
) (
    input  logic [  FLOPS-1:0] state_i,
    input  logic [  RAM_W-1:0] ram_data_i,
    input  logic [TP_CTRL-1:0] tp_ctrl_en_i,
    input  logic [ TP_OBS-1:0] obs_state_i,
    input  logic [ TP_OBS-1:0] tp_obs_en_i,
    output logic [  FLOPS-1:0] next_o,
    output logic [ TP_OBS-1:0] tp_obs_o
);
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // Hook controls
  // ==========================================================================

  // Written by the diagnosis tests between sessions
  bit                        use_gates = 1'b1;
  bit                        fault_enable = 1'b0;
  int unsigned               fault_site = 0;
  bit                        fault_value = 1'b0;

  logic        [  FLOPS-1:0] gate_state;
  logic        [  RAM_W-1:0] gate_ram;
  logic        [TP_CTRL-1:0] gate_ctrl_en;
  logic        [ TP_OBS-1:0] gate_obs_state;
  logic        [ TP_OBS-1:0] gate_obs_en;
  logic                      gate_enable;
  logic        [       15:0] gate_site;
  logic                      gate_value;
  logic        [  STATE-1:0] netlist_next;
  logic        [  FLOPS-1:0] gate_next;
  logic        [ TP_OBS-1:0] gate_observe;
  logic        [  FLOPS-1:0] reference_next;
  logic        [ TP_OBS-1:0] reference_site;
  logic        [ TP_OBS-1:0] reference_observe;

  // The diagnosis tests take +FAULT_NET alone and the value from their table
  initial begin
    if ($value$plusargs(
            "FAULT_NET=%d", fault_site
        ) && $value$plusargs(
            "FAULT_VALUE=%d", fault_value
        )) begin
      fault_enable = 1'b1;
      $display("amb_cut_logic: fault site %0d stuck at %0d", fault_site, fault_value);
    end
  end

  // ==========================================================================
  // Netlist and behavioural reference
  // ==========================================================================

  // Both logic copies read a snapshot taken when the CUT state or the RAM
  // data changes. Test processes write the hook controls and force the CUT
  // state, and without the snapshot Verilator evaluates the whole netlist
  // again at every step of the testbench. A new hook setting takes effect at
  // the next clock edge.
  always @(state_i or ram_data_i or tp_ctrl_en_i or obs_state_i or tp_obs_en_i) begin
    gate_state     = state_i;
    gate_ram       = ram_data_i;
    gate_ctrl_en   = tp_ctrl_en_i;
    gate_obs_state = obs_state_i;
    gate_obs_en    = tp_obs_en_i;
    gate_enable    = fault_enable;
    gate_site      = 16'(fault_site);
    gate_value     = fault_value;
  end

  // The netlist holds the observe cells and enables as flops of its state
  amb_cut_gates #(
      .FLOPS(STATE)
  ) u_gates (
      .state_i       ({gate_obs_en, gate_ctrl_en, gate_obs_state, gate_state}),
      .ram_data_i    (gate_ram),
      .next_o        (netlist_next),
      .fault_enable_i(gate_enable),
      .fault_site_i  (gate_site),
      .fault_value_i (gate_value)
  );

  amb_cut_logic_ref #(
      .LANES    (LANES),
      .TP_CTRL  (TP_CTRL),
      .TP_OBS   (TP_OBS),
      .CTRL_SITE(CTRL_SITE),
      .CTRL_ONE (CTRL_ONE),
      .OBS_SITE (OBS_SITE)
  ) u_reference (
      .state_i     (gate_state),
      .ram_data_i  (gate_ram),
      .tp_ctrl_en_i(gate_ctrl_en),
      .next_o      (reference_next),
      .tp_obs_o    (reference_site)
  );

  // Observe hold mux of the reference
  assign reference_observe = (gate_obs_en & reference_site) | (~gate_obs_en & gate_obs_state);

  // The enables pass through the netlist unread
  assign gate_next    = netlist_next[FLOPS-1:0];
  assign gate_observe = netlist_next[FLOPS+:TP_OBS];
  assign next_o       = use_gates ? gate_next : reference_next;
  assign tp_obs_o     = use_gates ? gate_observe : reference_observe;

  // Good machine for the testbench's expected captures
  function automatic logic [FLOPS-1:0] next_state(
      logic [FLOPS-1:0] state, logic [RAM_W-1:0] ram_data, logic [TP_CTRL-1:0] ctrl_en = '0);
    return u_reference.next_state(state, ram_data, ctrl_en);
  endfunction

  function automatic logic [TP_OBS-1:0] observe_nodes(logic [FLOPS-1:0] state,
                                                      logic [TP_CTRL-1:0] ctrl_en = '0);
    return u_reference.observe_nodes(state, ctrl_en);
  endfunction

endmodule
