// ============================================================================
// amb_regfile.sv : register map, configuration shadow and commands
// ============================================================================

`include "amb_assert.svh"

module amb_regfile
  import amb_pkg::*;
#(
  parameter int unsigned CHAINS      = 256,
  parameter int unsigned MAX_LEN     = 512,
  parameter int unsigned PRPG_W      = 64,
  parameter int unsigned MISR_W      = 64,
  parameter int unsigned GROUPS      = 8,
  parameter int unsigned CHANNELS    = 8,
  parameter int unsigned SEEDS       = 64,
  parameter int unsigned INTERVALS   = 64,
  parameter int unsigned STORE_WORDS = 512,
  parameter int unsigned SE_PIPE     = 2
) (
  input logic clk_i,
  // Reset also gates the assertions, which Verilator takes for a synchronous use
  /* verilator lint_off SYNCASYNCNET */
  input logic rst_ni,
  /* verilator lint_on SYNCASYNCNET */

  // APB access, performed first within a cycle. The address is decoded
  // when the access is taken, a cycle ahead of its commit, and address bits
  // 4:2 then select the entry of the log, fail map and POLY blocks.
  input  logic                apb_take_i,
  input  logic [  APB_AW-1:2] apb_take_addr_i,
  input  logic                apb_commit_i,
  input  logic                apb_write_i,
  input  logic [         2:0] apb_entry_i,
  input  logic [  APB_DW-1:0] apb_wdata_i,
  input  logic [APB_DW/8-1:0] apb_strb_i,
  output logic                apb_error_o,
  output logic [  APB_DW-1:0] apb_rdata_o,

  // TDR access, performed after the APB access
  input  logic              tdr_take_i,
  input  logic [APB_AW-1:2] tdr_take_addr_i,
  input  logic              tdr_commit_i,
  input  logic              tdr_write_i,
  input  logic [       2:0] tdr_entry_i,
  input  logic [APB_DW-1:0] tdr_wdata_i,
  output logic              tdr_error_o,
  output logic [APB_DW-1:0] tdr_rdata_o,

  // Session control
  input  logic               sm_start_i,
  input  logic               sm_abort_i,
  input  logic               busy_i,
  input  logic               shadow_load_i,
  input  status_t            status_i,
  output cfg_t               cfg_o,
  output cmd_t               cmd_o,
  output logic    [IRQS-1:0] irq_clear_o,
  output logic    [IRQS-1:0] irq_enable_o
);

  if (SE_PIPE > MAX_SE_PIPE) begin : g_bad_se_pipe
    $error("SE_PIPE out of range");
  end

  // ==========================================================================
  // Build constants
  // ==========================================================================

  localparam int unsigned STORE_LOG2 = $clog2(STORE_WORDS);
  localparam int unsigned BYTES = APB_DW / 8;

  localparam logic [APB_DW-1:0] BUILD0_VALUE = {16'(MAX_LEN), 16'(CHAINS)};
  localparam logic [APB_DW-1:0] BUILD1_VALUE = {
    7'd0, 5'(CHANNELS), 4'(GROUPS), 8'(MISR_W), 8'(PRPG_W)
  };
  localparam logic [APB_DW-1:0] BUILD2_VALUE = {
    4'(STORE_LOG2), 3'(SE_PIPE), 9'(INTERVALS), 7'd0, 9'(SEEDS)
  };

  localparam logic [MAX_PRPG_W-1:0] POLY_MASK = {MAX_PRPG_W{1'b1}} >> (MAX_PRPG_W - PRPG_W);
  localparam logic [MAX_GROUPS-1:0] GROUP_MASK = {MAX_GROUPS{1'b1}} >> (MAX_GROUPS - GROUPS);

  // Register offsets past the last entry of each block
  localparam logic [APB_AW-1:0] ERR_LOG_END = REG_ERR_LOG0 + APB_AW'(4 * ERR_DEPTH);
  localparam logic [APB_AW-1:0] FAIL_MAP_END = REG_FAIL_MAP0 + APB_AW'(MAX_INTERVALS / 8);
  localparam logic [APB_AW-1:0] POLY_END = REG_POLY0 + APB_AW'(MAX_PRPG_W / 8);

  // ==========================================================================
  // Register kinds
  // ==========================================================================

  typedef enum logic [5:0] {
    KIND_UNMAPPED,
    KIND_ID,
    KIND_BUILD0,
    KIND_BUILD1,
    KIND_BUILD2,
    KIND_CTRL,
    KIND_STATUS,
    KIND_FAIL_INTERVAL,
    KIND_PROGRESS,
    KIND_STALLS,
    KIND_IRQ_STATUS,
    KIND_IRQ_ENABLE,
    KIND_ERR_STATUS,
    KIND_ERR_LOG,
    KIND_FAIL_MAP,
    KIND_MODE,
    KIND_LENGTH,
    KIND_CAPTURE,
    KIND_SHAPE,
    KIND_HOLD,
    KIND_PATTERNS,
    KIND_RESEED,
    KIND_TOPUP,
    KIND_TIMEOUT0,
    KIND_TIMEOUT1,
    KIND_WATCHDOG,
    KIND_SEED_BASE,
    KIND_GOLD_BASE,
    KIND_DUMP_BASE,
    KIND_SMASK_BASE,
    KIND_PMASK_BASE,
    KIND_PMASK_COUNT,
    KIND_STREAM_BASE,
    KIND_STREAM_WORDS,
    KIND_POLY
  } kind_e;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;
  localparam int unsigned CTRL_CLEAR = 2;
  localparam int unsigned CTRL_BITS = 3;

  function automatic kind_e decode(logic [APB_AW-1:2] index);
    logic [APB_AW-1:0] word = {index, 2'b00};
    if (word >= REG_ERR_LOG0 && word < ERR_LOG_END) return KIND_ERR_LOG;
    if (word >= REG_FAIL_MAP0 && word < FAIL_MAP_END) return KIND_FAIL_MAP;
    if (word >= REG_POLY0 && word < POLY_END) return KIND_POLY;
    case (word)
      REG_ID:            return KIND_ID;
      REG_BUILD0:        return KIND_BUILD0;
      REG_BUILD1:        return KIND_BUILD1;
      REG_BUILD2:        return KIND_BUILD2;
      REG_CTRL:          return KIND_CTRL;
      REG_STATUS:        return KIND_STATUS;
      REG_FAIL_INTERVAL: return KIND_FAIL_INTERVAL;
      REG_PROGRESS:      return KIND_PROGRESS;
      REG_STALLS:        return KIND_STALLS;
      REG_IRQ_STATUS:    return KIND_IRQ_STATUS;
      REG_IRQ_ENABLE:    return KIND_IRQ_ENABLE;
      REG_ERR_STATUS:    return KIND_ERR_STATUS;
      REG_MODE:          return KIND_MODE;
      REG_LENGTH:        return KIND_LENGTH;
      REG_CAPTURE:       return KIND_CAPTURE;
      REG_SHAPE:         return KIND_SHAPE;
      REG_HOLD:          return KIND_HOLD;
      REG_PATTERNS:      return KIND_PATTERNS;
      REG_RESEED:        return KIND_RESEED;
      REG_TOPUP:         return KIND_TOPUP;
      REG_TIMEOUT0:      return KIND_TIMEOUT0;
      REG_TIMEOUT1:      return KIND_TIMEOUT1;
      REG_WATCHDOG:      return KIND_WATCHDOG;
      REG_SEED_BASE:     return KIND_SEED_BASE;
      REG_GOLD_BASE:     return KIND_GOLD_BASE;
      REG_DUMP_BASE:     return KIND_DUMP_BASE;
      REG_SMASK_BASE:    return KIND_SMASK_BASE;
      REG_PMASK_BASE:    return KIND_PMASK_BASE;
      REG_PMASK_COUNT:   return KIND_PMASK_COUNT;
      REG_STREAM_BASE:   return KIND_STREAM_BASE;
      REG_STREAM_WORDS:  return KIND_STREAM_WORDS;
      default:           return KIND_UNMAPPED;
    endcase
  endfunction

  function automatic logic is_read_only(kind_e kind);
    case (kind)
      KIND_ID, KIND_BUILD0, KIND_BUILD1, KIND_BUILD2, KIND_STATUS, KIND_FAIL_INTERVAL,
      KIND_PROGRESS, KIND_STALLS, KIND_ERR_STATUS, KIND_ERR_LOG, KIND_FAIL_MAP:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic logic is_program(kind_e kind);
    return kind >= KIND_MODE;
  endfunction

  function automatic logic access_error(kind_e kind, logic write, logic locked);
    if (kind == KIND_UNMAPPED) return 1'b1;
    if (!write) return 1'b0;
    return is_read_only(kind) || (is_program(kind) && locked);
  endfunction

  // ==========================================================================
  // Programming register layout
  // ==========================================================================

  function automatic cfg_t reset_program();
    cfg_t value = '0;
    value.group_enable = GROUP_MASK;
    value.length       = LEN_W'(16);
    value.settle       = NIBBLE_W'(2);
    value.dead         = NIBBLE_W'(1);
    value.gap          = NIBBLE_W'(1);
    for (int unsigned g = 0; g < GROUPS; g++) value.k[g] = K_W'(1);
    value.stride          = CHAIN_W'(1);
    value.interval_length = 16'd1;
    value.intervals       = COUNT_W'(1);
    value.seed_count      = COUNT_W'(1);
    value.channels        = CHANNEL_W'(1);
    value.pwr_timeout     = TIMEOUT_W'(16'h0100);
    value.quiesce_timeout = TIMEOUT_W'(16'h0100);
    value.reset_timeout   = TIMEOUT_W'(16'h0100);
    value.poly            = default_poly(PRPG_W) & POLY_MASK;
    return value;
  endfunction

  function automatic logic [APB_DW-1:0] program_image(cfg_t settings, kind_e kind,
                                                      logic [1:0] index);
    logic [APB_DW-1:0] image = '0;
    case (kind)
      KIND_MODE: begin
        image[0]     = settings.topup;
        image[1]     = settings.plain;
        image[3:2]   = settings.divider;
        image[4]     = settings.double_pulse;
        image[5]     = settings.stagger;
        image[6]     = settings.launch_on_shift;
        image[8]     = settings.static_mask_enable;
        image[9]     = settings.pattern_mask_enable;
        image[10]    = settings.dump_enable;
        image[11]    = settings.stream_from_store;
        image[12]    = settings.sig_unload;
        image[23:16] = settings.group_enable;
      end
      KIND_LENGTH:       image[LEN_W-1:0] = settings.length;
      KIND_CAPTURE: begin
        image[3:0]  = settings.settle;
        image[7:4]  = settings.dead;
        image[11:8] = settings.gap;
      end
      KIND_SHAPE:        image[MAX_GROUPS*K_W-1:0] = settings.k;
      KIND_HOLD: begin
        image[CHAIN_W-1:0] = settings.hold;
        image[16+:CHAIN_W] = settings.stride;
      end
      KIND_PATTERNS: begin
        image[15:0]        = settings.interval_length;
        image[16+:COUNT_W] = settings.intervals;
      end
      KIND_RESEED: begin
        image[15:0]        = settings.reseed_period;
        image[16+:COUNT_W] = settings.seed_count;
      end
      KIND_TOPUP:        image[CHANNEL_W-1:0] = settings.channels;
      KIND_TIMEOUT0:     image = {settings.quiesce_timeout, settings.pwr_timeout};
      KIND_TIMEOUT1:     image[TIMEOUT_W-1:0] = settings.reset_timeout;
      KIND_WATCHDOG:     image = settings.watchdog;
      KIND_SEED_BASE:    image[STORE_AW-1:0] = settings.seed_base;
      KIND_GOLD_BASE:    image[STORE_AW-1:0] = settings.gold_base;
      KIND_DUMP_BASE:    image[STORE_AW-1:0] = settings.dump_base;
      KIND_SMASK_BASE:   image[STORE_AW-1:0] = settings.smask_base;
      KIND_PMASK_BASE:   image[STORE_AW-1:0] = settings.pmask_base;
      KIND_PMASK_COUNT:  image[STORE_AW-1:0] = settings.pmask_count;
      KIND_STREAM_BASE:  image[STORE_AW-1:0] = settings.stream_base;
      KIND_STREAM_WORDS: image[STORE_AW-1:0] = settings.stream_words;
      KIND_POLY:         image = settings.poly[APB_DW*index+:APB_DW];
      default:           image = '0;
    endcase
    return image;
  endfunction

  // Byte lanes without a strobe keep their old value
  function automatic cfg_t write_program(cfg_t settings, kind_e kind, logic [1:0] index,
                                         logic [APB_DW-1:0] wdata, logic [BYTES-1:0] strb);
    logic [APB_DW-1:0] image = program_image(settings, kind, index);
    cfg_t              value = settings;
    for (int unsigned b = 0; b < BYTES; b++) begin
      if (strb[b]) image[8*b+:8] = wdata[8*b+:8];
    end
    case (kind)
      KIND_MODE: begin
        value.topup               = image[0];
        value.plain               = image[1];
        value.divider             = image[3:2];
        value.double_pulse        = image[4];
        value.stagger             = image[5];
        value.launch_on_shift     = image[6];
        value.static_mask_enable  = image[8];
        value.pattern_mask_enable = image[9];
        value.dump_enable         = image[10];
        value.stream_from_store   = image[11];
        value.sig_unload          = image[12];
        value.group_enable        = image[23:16] & GROUP_MASK;
      end
      KIND_LENGTH:       value.length = image[LEN_W-1:0];
      KIND_CAPTURE: begin
        value.settle = image[3:0];
        value.dead   = image[7:4];
        value.gap    = image[11:8];
      end
      KIND_SHAPE: begin
        value.k = image[MAX_GROUPS*K_W-1:0];
        for (int unsigned g = GROUPS; g < MAX_GROUPS; g++) value.k[g] = '0;
      end
      KIND_HOLD: begin
        value.hold   = image[CHAIN_W-1:0];
        value.stride = image[16+:CHAIN_W];
      end
      KIND_PATTERNS: begin
        value.interval_length = image[15:0];
        value.intervals       = image[16+:COUNT_W];
      end
      KIND_RESEED: begin
        value.reseed_period = image[15:0];
        value.seed_count    = image[16+:COUNT_W];
      end
      KIND_TOPUP:        value.channels = image[CHANNEL_W-1:0];
      KIND_TIMEOUT0: begin
        value.pwr_timeout     = image[15:0];
        value.quiesce_timeout = image[31:16];
      end
      KIND_TIMEOUT1:     value.reset_timeout = image[TIMEOUT_W-1:0];
      KIND_WATCHDOG:     value.watchdog = image;
      KIND_SEED_BASE:    value.seed_base = image[STORE_AW-1:0];
      KIND_GOLD_BASE:    value.gold_base = image[STORE_AW-1:0];
      KIND_DUMP_BASE:    value.dump_base = image[STORE_AW-1:0];
      KIND_SMASK_BASE:   value.smask_base = image[STORE_AW-1:0];
      KIND_PMASK_BASE:   value.pmask_base = image[STORE_AW-1:0];
      KIND_PMASK_COUNT:  value.pmask_count = image[STORE_AW-1:0];
      KIND_STREAM_BASE:  value.stream_base = image[STORE_AW-1:0];
      KIND_STREAM_WORDS: value.stream_words = image[STORE_AW-1:0];
      KIND_POLY: begin
        value.poly[APB_DW*index+:APB_DW] = image & POLY_MASK[APB_DW*index+:APB_DW];
      end
      default:           ;
    endcase
    return value;
  endfunction

  // Fields of groups that do not exist are forced to zero in the shadow
  function automatic cfg_t shadow_view(cfg_t settings);
    cfg_t value = settings;
    value.group_enable = settings.group_enable & GROUP_MASK;
    for (int unsigned g = GROUPS; g < MAX_GROUPS; g++) value.k[g] = '0;
    return value;
  endfunction

  // ==========================================================================
  // Read images
  // ==========================================================================

  // Status images shared by both read ports
  logic [APB_DW-1:0] status_word;
  logic [APB_DW-1:0] fail_interval_word;
  logic [APB_DW-1:0] progress_word;
  logic [APB_DW-1:0] stalls_word;
  logic [APB_DW-1:0] irq_status_word;
  logic [APB_DW-1:0] err_status_word;

  always_comb begin
    status_word        = '0;
    status_word[0]     = status_i.busy;
    status_word[1]     = status_i.done;
    status_word[3:2]   = status_i.result;
    status_word[5:4]   = status_i.source;
    status_word[6]     = status_i.halted;
    status_word[7]     = status_i.paused;
    status_word[8]     = status_i.error;
    status_word[16:12] = status_i.state;
  end

  assign fail_interval_word = {status_i.fail_valid, 23'd0, status_i.fail_interval};
  assign progress_word      = {status_i.interval, status_i.pattern};
  assign stalls_word        = {16'd0, status_i.stalls};
  assign irq_status_word    = APB_DW'(status_i.irq_status);
  assign err_status_word    = APB_DW'({status_i.err_overflow, status_i.err_count});

  // The offset is address bits 4:2, which index the log, the fail map and POLY
  function automatic logic [APB_DW-1:0] read_image(kind_e kind, logic [2:0] offset, cfg_t settings,
                                                   logic [IRQS-1:0] irq_enable);
    logic [APB_DW-1:0] image;
    logic [       2:0] entry = offset - REG_ERR_LOG0[4:2];
    logic [       2:0] map_word = offset - REG_FAIL_MAP0[4:2];
    case (kind)
      KIND_ID:            image = ID_VALUE;
      KIND_BUILD0:        image = BUILD0_VALUE;
      KIND_BUILD1:        image = BUILD1_VALUE;
      KIND_BUILD2:        image = BUILD2_VALUE;
      KIND_STATUS:        image = status_word;
      KIND_FAIL_INTERVAL: image = fail_interval_word;
      KIND_PROGRESS:      image = progress_word;
      KIND_STALLS:        image = stalls_word;
      KIND_IRQ_STATUS:    image = irq_status_word;
      KIND_IRQ_ENABLE:    image = APB_DW'(irq_enable);
      KIND_ERR_STATUS:    image = err_status_word;
      KIND_ERR_LOG:       image = status_i.err_log[entry];
      KIND_FAIL_MAP:      image = status_i.fail_map[APB_DW*map_word+:APB_DW];
      default:            image = program_image(settings, kind, offset[1:0]);
    endcase
    return image;
  endfunction

  // ==========================================================================
  // Access decode
  // ==========================================================================

  kind_e apb_kind_q;
  kind_e tdr_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apb_kind_q <= KIND_UNMAPPED;
      tdr_kind_q <= KIND_UNMAPPED;
    end else begin
      if (apb_take_i) apb_kind_q <= decode(apb_take_addr_i);
      if (tdr_take_i) tdr_kind_q <= decode(tdr_take_addr_i);
    end
  end

  logic apb_accept;
  logic tdr_accept;

  assign apb_error_o = access_error(apb_kind_q, apb_write_i, busy_i);
  assign tdr_error_o = access_error(tdr_kind_q, tdr_write_i, busy_i);
  assign apb_accept  = apb_commit_i && apb_write_i && !apb_error_o;
  assign tdr_accept  = tdr_commit_i && tdr_write_i && !tdr_error_o;

  // ==========================================================================
  // Registers
  // ==========================================================================

  cfg_t                 program_q;
  cfg_t                 program_d;
  cfg_t                 program_apb;
  cfg_t                 cfg_q;
  logic [     IRQS-1:0] irq_enable_q;
  logic [     IRQS-1:0] irq_enable_d;
  logic [     IRQS-1:0] irq_enable_apb;
  logic [     IRQS-1:0] irq_clear_q;
  logic [     IRQS-1:0] irq_clear_d;
  logic [CTRL_BITS-1:0] apb_ctrl_q;
  logic [CTRL_BITS-1:0] apb_ctrl_d;
  logic [CTRL_BITS-1:0] tdr_ctrl_q;
  logic [CTRL_BITS-1:0] tdr_ctrl_d;

  // The TDR write lands on top of a same-cycle APB write
  always_comb begin
    program_apb    = program_q;
    irq_enable_apb = irq_enable_q;
    apb_ctrl_d     = '0;
    irq_clear_d    = '0;
    if (apb_accept) begin
      if (is_program(apb_kind_q)) begin
        program_apb =
            write_program(program_q, apb_kind_q, apb_entry_i[1:0], apb_wdata_i, apb_strb_i);
      end
      if (apb_strb_i[0]) begin
        case (apb_kind_q)
          KIND_CTRL:       apb_ctrl_d = apb_wdata_i[CTRL_BITS-1:0];
          KIND_IRQ_STATUS: irq_clear_d = apb_wdata_i[IRQS-1:0];
          KIND_IRQ_ENABLE: irq_enable_apb = apb_wdata_i[IRQS-1:0];
          default:         ;
        endcase
      end
    end

    program_d    = program_apb;
    irq_enable_d = irq_enable_apb;
    tdr_ctrl_d   = '0;
    if (tdr_accept) begin
      if (is_program(tdr_kind_q)) begin
        program_d = write_program(program_apb, tdr_kind_q, tdr_entry_i[1:0], tdr_wdata_i, '1);
      end
      case (tdr_kind_q)
        KIND_CTRL:       tdr_ctrl_d = tdr_wdata_i[CTRL_BITS-1:0];
        KIND_IRQ_STATUS: irq_clear_d = irq_clear_d | tdr_wdata_i[IRQS-1:0];
        KIND_IRQ_ENABLE: irq_enable_d = tdr_wdata_i[IRQS-1:0];
        default:         ;
      endcase
    end
  end

  // A write in the cycle of the shadow load is part of the shadow
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      program_q    <= reset_program();
      cfg_q        <= shadow_view(reset_program());
      irq_enable_q <= '0;
      irq_clear_q  <= '0;
      apb_ctrl_q   <= '0;
      tdr_ctrl_q   <= '0;
    end else begin
      program_q    <= program_d;
      irq_enable_q <= irq_enable_d;
      irq_clear_q  <= irq_clear_d;
      apb_ctrl_q   <= apb_ctrl_d;
      tdr_ctrl_q   <= tdr_ctrl_d;
      if (shadow_load_i) cfg_q <= shadow_view(program_d);
    end
  end

  assign cfg_o        = cfg_q;
  assign irq_enable_o = irq_enable_q;
  assign irq_clear_o  = irq_clear_q;

  // ==========================================================================
  // Read ports
  // ==========================================================================

  assign apb_rdata_o  = read_image(apb_kind_q, apb_entry_i, program_q, irq_enable_q);
  assign tdr_rdata_o  = read_image(tdr_kind_q, tdr_entry_i, program_q, irq_enable_q);

  // ==========================================================================
  // Commands
  // ==========================================================================

  // The edge detectors take their first sample after reset as the old level,
  // so a level that is already high when reset ends does not start a session.
  logic sm_sampled_q;
  logic sm_start_q;
  logic sm_abort_q;
  logic sm_start_edge;
  logic sm_abort_edge;
  cmd_t cmd_q;
  cmd_t cmd_d;

  assign sm_start_edge = sm_sampled_q && sm_start_i && !sm_start_q;
  assign sm_abort_edge = sm_sampled_q && sm_abort_i && !sm_abort_q;

  always_comb begin
    cmd_d       = '0;
    cmd_d.clear = apb_ctrl_q[CTRL_CLEAR] || tdr_ctrl_q[CTRL_CLEAR];

    cmd_d.start = sm_start_edge || apb_ctrl_q[CTRL_START] || tdr_ctrl_q[CTRL_START];
    if (sm_start_edge) cmd_d.start_source = SRC_SM;
    else if (apb_ctrl_q[CTRL_START]) cmd_d.start_source = SRC_APB;
    else if (tdr_ctrl_q[CTRL_START]) cmd_d.start_source = SRC_TDR;

    cmd_d.abort = sm_abort_edge || apb_ctrl_q[CTRL_ABORT] || tdr_ctrl_q[CTRL_ABORT];
    if (sm_abort_edge) cmd_d.abort_source = SRC_SM;
    else if (apb_ctrl_q[CTRL_ABORT]) cmd_d.abort_source = SRC_APB;
    else if (tdr_ctrl_q[CTRL_ABORT]) cmd_d.abort_source = SRC_TDR;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sm_sampled_q <= 1'b0;
      sm_start_q   <= 1'b0;
      sm_abort_q   <= 1'b0;
      cmd_q        <= '0;
    end else begin
      sm_sampled_q <= 1'b1;
      sm_start_q   <= sm_start_i;
      sm_abort_q   <= sm_abort_i;
      cmd_q        <= cmd_d;
    end
  end

  assign cmd_o = cmd_q;

  // ==========================================================================
  // Checks
  // ==========================================================================

  `AMB_ASSERT(start_has_source, cmd_o.start == (cmd_o.start_source != SRC_NONE))
  `AMB_ASSERT(abort_has_source, cmd_o.abort == (cmd_o.abort_source != SRC_NONE))
  `AMB_ASSERT(locked_program_stable, $past(busy_i) |-> program_q == $past(program_q))
  `AMB_ASSERT(shadow_stable, $past(shadow_load_i) || $stable(cfg_q))
  `AMB_ASSERT(poly_high_zero, (program_q.poly & ~POLY_MASK) == '0)
  `AMB_ASSERT(shadow_groups_exist, (cfg_q.group_enable & ~GROUP_MASK) == '0)
  `AMB_ASSERT_KNOWN(cmd_known, cmd_o)
  `AMB_ASSERT_KNOWN(cfg_known, cfg_o)
  `AMB_COVER(apb_tdr_same_cycle, apb_accept && tdr_accept)
  `AMB_COVER(start_merge, sm_start_edge && (apb_ctrl_q[CTRL_START] || tdr_ctrl_q[CTRL_START]))

endmodule
