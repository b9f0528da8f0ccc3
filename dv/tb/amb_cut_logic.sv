// ============================================================================
// amb_cut_logic.sv : next-state logic of the CUT model
// ============================================================================

// Kept free of package imports so that Yosys can map this file on its own.
// The flop layout must match flop_count() and the X-source numbering in
// amb_cut_pkg.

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

  // ==========================================================================
  // Widths and constants
  // ==========================================================================

  localparam int unsigned OP_W = 16;
  localparam int unsigned PART_W = 24;
  localparam int unsigned PROD_W = 32;
  localparam int unsigned ACC_W = 40;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned COUNT_W = 8;
  localparam int unsigned BYTE_W = 8;
  localparam int unsigned VALID_W = 3;
  localparam int unsigned GMODE_W = 8;
  localparam int unsigned STAT_W = 8;
  localparam int unsigned CYCLE_W = 16;

  // Reflected CRC-32 (IEEE 802.3)
  localparam logic [CRC_W-1:0] CRC_POLY = 32'hEDB8_8320;

  localparam logic [ACC_W-1:0] ACC_MAX = {1'b0, {(ACC_W - 1) {1'b1}}};
  localparam logic [ACC_W-1:0] ACC_MIN = {1'b1, {(ACC_W - 1) {1'b0}}};

  // ==========================================================================
  // Flop layout
  // ==========================================================================

  typedef struct packed {
    logic issue;
    logic word;
    logic saturate;
    logic subtract;
  } mode_t;

  typedef struct packed {
    logic [OP_W-1:0]    op_a;
    logic [OP_W-1:0]    op_b;
    logic [PART_W-1:0]  part_lo;
    logic [PART_W-1:0]  part_hi;
    logic [PROD_W-1:0]  full_product;
    logic [ACC_W-1:0]   acc;
    logic               saturated;
    logic               overflow;
    logic [CRC_W-1:0]   crc_data;
    logic [CRC_W-1:0]   crc;
    mode_t              mode;
    logic [COUNT_W-1:0] count;
    logic [1:0]         byte_sel;
    logic [VALID_W-1:0] valid;
  } lane_t;

  typedef struct packed {
    logic [CYCLE_W-1:0] cycle;
    logic [GMODE_W-1:0] global_mode;
    logic [STAT_W-1:0]  status;
  } control_t;

  // Lane 0 sits at bit 0, the RAM flops at the top
  typedef struct packed {
    logic [RAM_W-1:0]  ram_stage;
    logic [RAM_W-1:0]  ram_data;
    control_t          control;
    lane_t [LANES-1:0] lane;
  } cut_state_t;

  if ($bits(lane_t) != LANE_FLOPS || $bits(cut_state_t) != FLOPS) begin : gen_layout_check
    $error("amb_cut_logic: flop layout does not match LANE_FLOPS");
  end

  // ==========================================================================
  // CRC-32
  // ==========================================================================

  function automatic logic [CRC_W-1:0] crc_byte(logic [CRC_W-1:0] crc, logic [BYTE_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc ^ CRC_W'(data);
    for (int unsigned i = 0; i < BYTE_W; i++) begin
      value = (value >> 1) ^ (value[0] ? CRC_POLY : '0);
    end
    return value;
  endfunction

  function automatic logic [CRC_W-1:0] crc_word(logic [CRC_W-1:0] crc, logic [CRC_W-1:0] data);
    logic [CRC_W-1:0] value;
    value = crc ^ data;
    for (int unsigned i = 0; i < CRC_W; i++) begin
      value = (value >> 1) ^ (value[0] ? CRC_POLY : '0);
    end
    return value;
  endfunction

  // ==========================================================================
  // One lane
  // ==========================================================================

  // Lane i takes operands and CRC data from lane i-1
  function automatic lane_t lane_next(lane_t cur, logic [OP_W-1:0] prev_crc,
                                      logic [OP_W-1:0] prev_product, logic [CRC_W-1:0] prev_acc,
                                      logic enable);
    lane_t           next;
    logic            issue;
    logic  [ACC_W:0] acc_ext;
    logic  [ACC_W:0] addend;
    logic  [ACC_W:0] sum;
    logic            wrap;

    next  = cur;
    issue = cur.mode.issue | enable;

    // Operand registers
    if (issue) begin
      next.op_a = cur.mode.word ? prev_crc : cur.crc_data[CRC_W-1:CRC_W-OP_W];
      next.op_b = prev_product ^ {cur.count, cur.count};
    end

    // Partial products
    if (cur.valid[0]) begin
      next.part_lo = PART_W'(cur.op_a) * PART_W'(cur.op_b[BYTE_W-1:0]);
      next.part_hi = PART_W'(cur.op_a) * PART_W'(cur.op_b[OP_W-1:BYTE_W]);
    end

    // Product register
    if (cur.valid[1]) begin
      next.full_product = PROD_W'(cur.part_lo) + (PROD_W'(cur.part_hi) << BYTE_W);
    end

    // Accumulator with saturation or sticky overflow
    acc_ext = {cur.acc[ACC_W-1], cur.acc};
    addend  = (ACC_W + 1)'(cur.full_product);
    sum     = cur.mode.subtract ? acc_ext - addend : acc_ext + addend;
    wrap    = sum[ACC_W] ^ sum[ACC_W-1];
    if (cur.valid[2]) begin
      if (cur.count == '0) begin
        next.acc       = ACC_W'(cur.full_product);
        next.saturated = 1'b0;
        next.overflow  = 1'b0;
      end else if (wrap && cur.mode.saturate) begin
        next.acc       = sum[ACC_W] ? ACC_MIN : ACC_MAX;
        next.saturated = 1'b1;
      end else begin
        next.acc      = sum[ACC_W-1:0];
        next.overflow = cur.overflow | wrap;
      end
    end

    // CRC over the previous lane's accumulator
    if (cur.mode.word) begin
      next.crc      = crc_word(cur.crc, cur.crc_data);
      next.crc_data = prev_acc;
      next.byte_sel = '0;
    end else begin
      next.crc      = crc_byte(cur.crc, cur.crc_data[BYTE_W-1:0]);
      next.crc_data = (cur.byte_sel == 2'd3) ? prev_acc : {8'h00, cur.crc_data[CRC_W-1:BYTE_W]};
      next.byte_sel = cur.byte_sel + 2'd1;
    end

    // Control
    next.count = cur.count + COUNT_W'(issue);
    next.valid = {cur.valid[VALID_W-2:0], issue};
    if (cur.count == '1) begin
      next.mode = mode_t'(cur.crc[3:0]);
    end
    return next;
  endfunction

  // ==========================================================================
  // Shared control
  // ==========================================================================

  function automatic control_t control_next(control_t cur, lane_t [LANES-1:0] lane);
    control_t next;
    logic     overflow_parity;
    logic     saturated_parity;
    logic     crc_parity;
    logic     valid_parity;

    overflow_parity  = 1'b0;
    saturated_parity = 1'b0;
    crc_parity       = 1'b0;
    valid_parity     = 1'b0;
    for (int unsigned l = 0; l < LANES; l++) begin
      overflow_parity ^= lane[l].overflow;
      saturated_parity ^= lane[l].saturated;
      crc_parity ^= lane[l].crc[CRC_W-1];
      valid_parity ^= lane[l].valid[VALID_W-1];
    end

    next        = cur;
    next.cycle  = cur.cycle + 1'b1;
    next.status = {cur.status[3:0], overflow_parity, saturated_parity, crc_parity, valid_parity};
    if (cur.cycle[3:0] == 4'd0) begin
      next.global_mode = {cur.global_mode[GMODE_W-2:0], cur.global_mode[GMODE_W-1]} ^ cur.status;
    end
    return next;
  endfunction

  // ==========================================================================
  // Whole CUT
  // ==========================================================================

  // Also called by the testbench for expected captures. Nothing reads the RAM
  // stage, so its X stays inside its own chain.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cut_state_t next_state(cut_state_t state, logic [RAM_W-1:0] ram_data);
    /* verilator lint_on UNUSEDSIGNAL */
    cut_state_t  next;
    int unsigned prev;
    for (int unsigned l = 0; l < LANES; l++) begin
      prev = (l + LANES - 1) % LANES;
      next.lane[l] = lane_next(
          state.lane[l],
          state.lane[prev].crc[OP_W-1:0],
          state.lane[prev].full_product[PROD_W-1:PROD_W-OP_W],
          state.lane[prev].acc[ACC_W-1:ACC_W-CRC_W],
          state.control.global_mode[l%GMODE_W]
      );
    end
    next.control   = control_next(state.control, state.lane);
    next.ram_data  = ram_data;
    next.ram_stage = state.ram_data;
    return next;
  endfunction

  assign next_o = next_state(state_i, ram_data_i);

endmodule
