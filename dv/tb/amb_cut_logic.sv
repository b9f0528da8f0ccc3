// ============================================================================
// amb_cut_logic.sv : next-state logic of the CUT model
// ============================================================================

// Kept free of package imports so that Yosys can map this file on its own.
// The flop layout must match flop_count() and the X-source numbering in
// amb_cut_pkg, and the test-point site numbering must match the site table
// there.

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
    localparam int unsigned              FLOPS      = LANES * LANE_FLOPS + TOP_FLOPS
) (
    input  logic [  FLOPS-1:0] state_i,
    input  logic [  RAM_W-1:0] ram_data_i,
    input  logic [TP_CTRL-1:0] tp_ctrl_en_i,
    output logic [  FLOPS-1:0] next_o,
    output logic [ TP_OBS-1:0] tp_obs_o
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
  // Test-point sites
  // ==========================================================================

  // Site numbers run lane by lane, LANE_SITES each, then the shared control
  typedef enum int unsigned {
    SITE_ISSUE      = 0,
    SITE_COUNT_FULL = 1,
    SITE_COUNT_ZERO = 2,
    SITE_BYTE_LAST  = 3,
    SITE_WRAP       = 4,
    SITE_CLAMP      = 5,
    SITE_SUM_SIGN   = 6,
    SITE_STICKY     = 7
  } lane_site_e;

  typedef enum int unsigned {SITE_CYCLE_WRAP = 0} control_site_e;

  localparam int unsigned LANE_SITES = 8;
  localparam int unsigned CONTROL_SITES = 1;
  localparam int unsigned SITES = LANES * LANE_SITES + CONTROL_SITES;

  typedef logic [SITES-1:0] sites_t;
  typedef logic [LANE_SITES-1:0] lane_sites_t;
  typedef logic [CONTROL_SITES-1:0] control_sites_t;

  if (TP_CTRL < 1 || TP_CTRL > 256 || TP_OBS < 1 || TP_OBS > 256) begin : gen_tp_check
    $error("amb_cut_logic: TP_CTRL %0d or TP_OBS %0d out of range", TP_CTRL, TP_OBS);
  end
  if (SITES > 256) begin : gen_site_check
    $error("amb_cut_logic: %0d sites do not fit the 8-bit site numbers", SITES);
  end

  // A control point ANDs its site with the inverted enable or ORs it with the
  // enable. An OR point wins where both act on one site.
  function automatic logic site_value(logic value, logic force_zero, logic force_one);
    return (value & ~force_zero) | force_one;
  endfunction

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

  typedef struct packed {
    lane_t       next;
    lane_sites_t node;
  } lane_result_t;

  // Lane i takes operands and CRC data from lane i-1
  function automatic lane_result_t lane_next(
      lane_t cur, logic [OP_W-1:0] prev_crc, logic [OP_W-1:0] prev_product,
      logic [CRC_W-1:0] prev_acc, logic enable, lane_sites_t force_zero, lane_sites_t force_one);
    lane_t                 next;
    lane_sites_t           node;
    logic                  issue;
    logic        [ACC_W:0] acc_ext;
    logic        [ACC_W:0] addend;
    logic        [ACC_W:0] sum;
    logic                  wrap;
    logic                  clamp;
    logic                  sum_sign;
    logic                  count_full;
    logic                  count_zero;
    logic                  byte_last;

    next = cur;

    // Sites
    issue = site_value(cur.mode.issue | enable, force_zero[SITE_ISSUE], force_one[SITE_ISSUE]);
    count_full =
        site_value(cur.count == '1, force_zero[SITE_COUNT_FULL], force_one[SITE_COUNT_FULL]);
    count_zero =
        site_value(cur.count == '0, force_zero[SITE_COUNT_ZERO], force_one[SITE_COUNT_ZERO]);
    byte_last =
        site_value(cur.byte_sel == 2'd3, force_zero[SITE_BYTE_LAST], force_one[SITE_BYTE_LAST]);
    acc_ext = {cur.acc[ACC_W-1], cur.acc};
    addend = (ACC_W + 1)'(cur.full_product);
    sum = cur.mode.subtract ? acc_ext - addend : acc_ext + addend;
    sum_sign = site_value(sum[ACC_W], force_zero[SITE_SUM_SIGN], force_one[SITE_SUM_SIGN]);
    wrap = site_value(sum[ACC_W] ^ sum[ACC_W-1], force_zero[SITE_WRAP], force_one[SITE_WRAP]);
    clamp = site_value(wrap & cur.mode.saturate, force_zero[SITE_CLAMP], force_one[SITE_CLAMP]);
    node[SITE_ISSUE] = issue;
    node[SITE_COUNT_FULL] = count_full;
    node[SITE_COUNT_ZERO] = count_zero;
    node[SITE_BYTE_LAST] = byte_last;
    node[SITE_WRAP] = wrap;
    node[SITE_CLAMP] = clamp;
    node[SITE_SUM_SIGN] = sum_sign;
    node[SITE_STICKY] =
        site_value(cur.overflow | wrap, force_zero[SITE_STICKY], force_one[SITE_STICKY]);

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
    if (cur.valid[2]) begin
      if (count_zero) begin
        next.acc       = ACC_W'(cur.full_product);
        next.saturated = 1'b0;
        next.overflow  = 1'b0;
      end else if (clamp) begin
        next.acc       = sum_sign ? ACC_MIN : ACC_MAX;
        next.saturated = 1'b1;
      end else begin
        next.acc      = sum[ACC_W-1:0];
        next.overflow = node[SITE_STICKY];
      end
    end

    // CRC over the previous lane's accumulator
    if (cur.mode.word) begin
      next.crc      = crc_word(cur.crc, cur.crc_data);
      next.crc_data = prev_acc;
      next.byte_sel = '0;
    end else begin
      next.crc      = crc_byte(cur.crc, cur.crc_data[BYTE_W-1:0]);
      next.crc_data = byte_last ? prev_acc : {8'h00, cur.crc_data[CRC_W-1:BYTE_W]};
      next.byte_sel = cur.byte_sel + 2'd1;
    end

    // Control
    next.count = cur.count + COUNT_W'(issue);
    next.valid = {cur.valid[VALID_W-2:0], issue};
    if (count_full) begin
      next.mode = mode_t'(cur.crc[3:0]);
    end
    return '{next: next, node: node};
  endfunction

  // ==========================================================================
  // Shared control
  // ==========================================================================

  typedef struct packed {
    control_t       next;
    control_sites_t node;
  } control_result_t;

  function automatic control_result_t control_next(control_t cur, lane_t [LANES-1:0] lane,
                                                   control_sites_t force_zero,
                                                   control_sites_t force_one);
    control_t       next;
    control_sites_t node;
    logic           overflow_parity;
    logic           saturated_parity;
    logic           crc_parity;
    logic           valid_parity;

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

    node[SITE_CYCLE_WRAP] =
        site_value(cur.cycle[3:0] == 4'd0, force_zero[SITE_CYCLE_WRAP], force_one[SITE_CYCLE_WRAP]);

    next = cur;
    next.cycle = cur.cycle + 1'b1;
    next.status = {cur.status[3:0], overflow_parity, saturated_parity, crc_parity, valid_parity};
    if (node[SITE_CYCLE_WRAP]) begin
      next.global_mode = {cur.global_mode[GMODE_W-2:0], cur.global_mode[GMODE_W-1]} ^ cur.status;
    end
    return '{next: next, node: node};
  endfunction

  // ==========================================================================
  // Whole CUT
  // ==========================================================================

  typedef struct packed {
    cut_state_t next;
    sites_t     node;
  } cut_result_t;

  // Control enables as forcing vectors over the sites. A site number past
  // the last site forces nothing.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic sites_t force_vector(logic [TP_CTRL-1:0] ctrl_en, bit one);
    logic [255:0] value = '0;
    for (int unsigned j = 0; j < TP_CTRL; j++) begin
      if (ctrl_en[j] && CTRL_ONE[j] == one) value[CTRL_SITE[j]] = 1'b1;
    end
    return sites_t'(value);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Nothing reads the RAM stage, so its X stays inside its own chain
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cut_result_t evaluate(cut_state_t state, logic [RAM_W-1:0] ram_data,
                                           logic [TP_CTRL-1:0] ctrl_en);
    /* verilator lint_on UNUSEDSIGNAL */
    cut_result_t     result;
    lane_result_t    lane;
    control_result_t control;
    sites_t          force_zero;
    sites_t          force_one;
    int unsigned     prev;

    force_zero = force_vector(ctrl_en, 1'b0);
    force_one  = force_vector(ctrl_en, 1'b1);
    for (int unsigned l = 0; l < LANES; l++) begin
      prev = (l + LANES - 1) % LANES;
      lane = lane_next(
          state.lane[l],
          state.lane[prev].crc[OP_W-1:0],
          state.lane[prev].full_product[PROD_W-1:PROD_W-OP_W],
          state.lane[prev].acc[ACC_W-1:ACC_W-CRC_W],
          state.control.global_mode[l%GMODE_W],
          force_zero[l*LANE_SITES+:LANE_SITES],
          force_one[l*LANE_SITES+:LANE_SITES]
      );
      result.next.lane[l] = lane.next;
      result.node[l*LANE_SITES+:LANE_SITES] = lane.node;
    end
    control = control_next(
        state.control,
        state.lane,
        force_zero[LANES*LANE_SITES+:CONTROL_SITES],
        force_one[LANES*LANE_SITES+:CONTROL_SITES]
    );
    result.next.control = control.next;
    result.node[LANES*LANE_SITES+:CONTROL_SITES] = control.node;
    result.next.ram_data = ram_data;
    result.next.ram_stage = state.ram_data;
    return result;
  endfunction

  function automatic logic [TP_OBS-1:0] observed_sites(sites_t node);
    logic [   255:0] all_nodes = 256'(node);
    logic [TP_OBS-1:0] value;
    for (int unsigned j = 0; j < TP_OBS; j++) value[j] = all_nodes[OBS_SITE[j]];
    return value;
  endfunction

  // Also called by the testbench for expected captures, with the control
  // enables of the pattern. Each of the two takes half of the result.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cut_state_t next_state(cut_state_t state, logic [RAM_W-1:0] ram_data,
                                            logic [TP_CTRL-1:0] ctrl_en = '0);
    cut_result_t result;
    result = evaluate(state, ram_data, ctrl_en);
    return result.next;
  endfunction

  // Every site, for the self-test
  function automatic sites_t site_values(cut_state_t state, logic [TP_CTRL-1:0] ctrl_en = '0);
    cut_result_t result;
    result = evaluate(state, '0, ctrl_en);
    return result.node;
  endfunction

  // Values that the observe cells capture while enabled
  function automatic logic [TP_OBS-1:0] observe_nodes(cut_state_t state,
                                                      logic [TP_CTRL-1:0] ctrl_en = '0);
    cut_result_t result;
    result = evaluate(state, '0, ctrl_en);
    return observed_sites(result.node);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Outputs
  // ==========================================================================

  cut_result_t result;

  assign result   = evaluate(state_i, ram_data_i, tp_ctrl_en_i);
  assign next_o   = result.next;

  assign tp_obs_o = observed_sites(result.node);

endmodule
