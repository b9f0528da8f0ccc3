// ============================================================================
// amb_xor_tree.sv : balanced XOR reduction
// ============================================================================

module amb_xor_tree #(
  parameter int unsigned WIDTH = 8
) (
  input  logic [WIDTH-1:0] data_i,
  output logic             parity_o
);

  if (WIDTH < 1) begin : g_bad_width
    $error("amb_xor_tree needs at least one input");
  end

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned LEAVES = 1 << LEVELS;

  // ==========================================================================
  // Tree levels
  // ==========================================================================

  // Leaves past WIDTH are tied to zero and fold away, so the depth is
  // ceil(log2(WIDTH)) XOR levels.
  for (genvar level = 0; level <= LEVELS; level++) begin : g_level
    localparam int unsigned NODES = LEAVES >> level;

    logic [NODES-1:0] node;

    if (level == 0) begin : g_leaves
      for (genvar n = 0; n < NODES; n++) begin : g_leaf
        if (n < WIDTH) begin : g_input
          assign node[n] = data_i[n];
        end else begin : g_pad
          assign node[n] = 1'b0;
        end
      end
    end else begin : g_inner
      for (genvar n = 0; n < NODES; n++) begin : g_node
        assign node[n] = g_level[level-1].node[2*n] ^ g_level[level-1].node[2*n+1];
      end
    end
  end

  assign parity_o = g_level[LEVELS].node[0];

endmodule
