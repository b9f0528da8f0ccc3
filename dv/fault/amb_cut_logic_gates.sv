// ============================================================================
// amb_cut_logic_gates.sv : gate-level CUT next-state logic with fault hook
// ============================================================================

// This module takes the name of the behavioural amb_cut_logic, so that amb_cut
// picks it up unchanged in the gate build. The behavioural module is compiled
// beside it as amb_cut_logic_ref and still provides next_state() for the
// testbench's goldens, which therefore always come from the good machine.
//
// Faults are injected by netlist rewriting: gate_cut.py puts a site on every
// net of the diagnosis table, and fault_site selects one by its table order.
// +FAULT_NET=<site> and +FAULT_VALUE=<0|1> together set the hook for the
// whole run.

/* verilator lint_off DECLFILENAME */
module amb_cut_logic #(
    parameter  int unsigned LANES      = 12,
    localparam int unsigned LANE_FLOPS = 235,
    localparam int unsigned TOP_FLOPS  = 96,
    localparam int unsigned RAM_W      = 32,
    localparam int unsigned FLOPS      = LANES * LANE_FLOPS + TOP_FLOPS
) (
    input  logic [FLOPS-1:0] state_i,
    input  logic [RAM_W-1:0] ram_data_i,
    output logic [FLOPS-1:0] next_o
);
  /* verilator lint_on DECLFILENAME */

  // ==========================================================================
  // Hook controls
  // ==========================================================================

  // Written by the diagnosis tests between sessions
  bit                      use_gates = 1'b1;
  bit                      fault_enable = 1'b0;
  int unsigned             fault_site = 0;
  bit                      fault_value = 1'b0;

  logic        [FLOPS-1:0] gate_state;
  logic        [RAM_W-1:0] gate_ram;
  logic                    gate_enable;
  logic        [     15:0] gate_site;
  logic                    gate_value;
  logic        [FLOPS-1:0] gate_next;
  logic        [FLOPS-1:0] reference_next;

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
  always @(state_i or ram_data_i) begin
    gate_state  = state_i;
    gate_ram    = ram_data_i;
    gate_enable = fault_enable;
    gate_site   = 16'(fault_site);
    gate_value  = fault_value;
  end

  amb_cut_gates #(
      .FLOPS(FLOPS)
  ) u_gates (
      .state_i       (gate_state),
      .ram_data_i    (gate_ram),
      .next_o        (gate_next),
      .fault_enable_i(gate_enable),
      .fault_site_i  (gate_site),
      .fault_value_i (gate_value)
  );

  amb_cut_logic_ref #(
      .LANES(LANES)
  ) u_reference (
      .state_i   (gate_state),
      .ram_data_i(gate_ram),
      .next_o    (reference_next)
  );

  assign next_o = use_gates ? gate_next : reference_next;

  // Good machine for the testbench's expected captures
  function automatic logic [FLOPS-1:0] next_state(logic [FLOPS-1:0] state,
                                                  logic [RAM_W-1:0] ram_data);
    return u_reference.next_state(state, ram_data);
  endfunction

endmodule
