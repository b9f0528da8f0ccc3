// ============================================================================
// tb_amb_regs.sv : amb_regs unit testbench against a register model
// ============================================================================

`timescale 1ns / 1ps

module tb_amb_regs;
  import amb_pkg::*;

  parameter int unsigned CHAINS = 256;
  parameter int unsigned MAX_LEN = 512;
  parameter int unsigned PRPG_W = 64;
  parameter int unsigned MISR_W = 64;
  parameter int unsigned GROUPS = 8;
  parameter int unsigned CHANNELS = 8;
  parameter int unsigned SEEDS = 64;
  parameter int unsigned INTERVALS = 64;
  parameter int unsigned STORE_WORDS = 512;
  parameter int unsigned SE_PIPE = 2;
  parameter int unsigned PHASES = 4;
  parameter int unsigned TP_CTRL = 16;
  parameter int unsigned TP_OBS = 16;
  parameter int unsigned PWR_LIMIT = 255;
  parameter int unsigned CYCLES = 200000;

  // ==========================================================================
  // Unit contract at the ports, in cycles
  // ==========================================================================

  // APB: taken in the first cycle with PSEL high while the slave is free,
  // register access in the next cycle, PREADY in the one after. A window
  // access has its address and strobes checked in the take cycle and asks
  // for the store from the next, where a write also meets the lock.
  // TDR and 1687 client ports: valid taken when free, register access in the
  // next cycle, done two cycles after that. The access of a cycle runs in the
  // order APB, TDR, client, and each read sees the writes of the ports
  // before it in that cycle.
  // CTRL written in cycle t gives cmd_o in t+2; an sm_* rise in t gives t+1.
  localparam int unsigned CMD_DELAY = 2;

  localparam logic [31:0] GROUP_MASK = 32'((1 << GROUPS) - 1);
  localparam logic [31:0] SHAPE_MASK = 32'((1 << (3 * GROUPS)) - 1);

  // ==========================================================================
  // Clock, reset and DUT
  // ==========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #1 clk = ~clk;

  logic                          psel;
  logic                          penable;
  logic                          pwrite;
  logic           [  APB_AW-1:0] paddr;
  logic           [  APB_DW-1:0] pwdata;
  logic           [APB_DW/8-1:0] pstrb;
  logic           [         2:0] pprot;
  logic                          pready;
  logic           [  APB_DW-1:0] prdata;
  logic                          pslverr;
  bus_req_t                      bus_req       [2];
  bus_rsp_t                      bus_rsp       [2];
  logic                          sm_start;
  logic                          sm_abort;
  logic                          busy;
  logic                          shadow_load;
  status_t                       status;
  bisect_result_t                bisect_result;
  cfg_t                          cfg;
  cmd_t                          cmd;
  logic           [    IRQS-1:0] irq_clear;
  logic           [    IRQS-1:0] irq_enable;
  apb_store_req_t                store_req;
  apb_store_rsp_t                store_rsp;
  reg_parity_t                   program_parity;
  logic                          timing_fail;
  logic           [         7:0] timing_index;
  reg_parity_t                   shadow_parity;
  logic                          dump_block;
  err_report_t                   port_err;

  amb_regs #(
    .CHAINS     (CHAINS),
    .MAX_LEN    (MAX_LEN),
    .PRPG_W     (PRPG_W),
    .MISR_W     (MISR_W),
    .GROUPS     (GROUPS),
    .CHANNELS   (CHANNELS),
    .SEEDS      (SEEDS),
    .INTERVALS  (INTERVALS),
    .STORE_WORDS(STORE_WORDS),
    .SE_PIPE    (SE_PIPE),
    .PHASES     (PHASES),
    .TP_CTRL    (TP_CTRL),
    .TP_OBS     (TP_OBS),
    .PWR_LIMIT  (PWR_LIMIT)
  ) dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .psel_i         (psel),
    .penable_i      (penable),
    .pwrite_i       (pwrite),
    .paddr_i        (paddr),
    .pwdata_i       (pwdata),
    .pstrb_i        (pstrb),
    .pprot_i        (pprot),
    .pready_o       (pready),
    .prdata_o       (prdata),
    .pslverr_o      (pslverr),
    .tdr_req_i      (bus_req[0]),
    .tdr_rsp_o      (bus_rsp[0]),
    .ijtag_req_i    (bus_req[1]),
    .ijtag_rsp_o    (bus_rsp[1]),
    .sm_start_i     (sm_start),
    .sm_abort_i     (sm_abort),
    .busy_i         (busy),
    .shadow_load_i  (shadow_load),
    .status_i       (status),
    .bisect_result_i(bisect_result),
    .cfg_o          (cfg),
    .cmd_o          (cmd),
    .irq_clear_o    (irq_clear),
    .irq_enable_o   (irq_enable),
    .program_parity_o     (program_parity),
    .shadow_timing_fail_o (timing_fail),
    .shadow_timing_index_o(timing_index),
    .shadow_parity_o      (shadow_parity),
    .dump_block_o         (dump_block),
    .apb_store_req_o      (store_req),
    .apb_store_rsp_i      (store_rsp),
    .port_err_o           (port_err)
  );

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  `include "amb_unit_rand.svh"

  // ==========================================================================
  // Register model
  // ==========================================================================

  typedef enum int {
    ACC_NONE,
    ACC_RO,
    ACC_WO,
    ACC_W1C,
    ACC_RW,
    ACC_PROGRAM
  } access_e;

  localparam int unsigned MODEL_WORDS = 200;

  access_e            reg_access    [MODEL_WORDS];
  logic        [31:0] reg_mask      [MODEL_WORDS];
  logic        [31:0] reg_reset     [MODEL_WORDS];
  logic        [31:0] reg_value     [MODEL_WORDS];
  int unsigned        mapped_offsets[          $];

  function automatic logic [31:0] poly_word(int unsigned n);
    logic [127:0] poly = default_poly(PRPG_W);
    return poly[32*n+:32];
  endfunction

  function automatic logic [31:0] poly_word_mask(int unsigned n);
    logic [31:0] mask = '0;
    for (int unsigned b = 0; b < 32; b++) mask[b] = (32 * n + b) < PRPG_W;
    return mask;
  endfunction

  task automatic define_reg(int unsigned offset, access_e access, logic [31:0] mask,
                            logic [31:0] reset);
    reg_access[offset/4] = access;
    reg_mask[offset/4]   = mask;
    reg_reset[offset/4]  = reset;
    mapped_offsets.push_back(offset);
  endtask

  // Section 11.1 of the specification, typed in
  task automatic build_map();
    for (int unsigned i = 0; i < MODEL_WORDS; i++) reg_access[i] = ACC_NONE;
    mapped_offsets.delete();
    define_reg('h000, ACC_RO, '0, '0);
    define_reg('h004, ACC_RO, '0, '0);
    define_reg('h008, ACC_RO, '0, '0);
    define_reg('h00C, ACC_RO, '0, '0);
    define_reg('h010, ACC_WO, 32'hFFFF, '0);
    define_reg('h014, ACC_RO, '0, '0);
    define_reg('h018, ACC_RO, '0, '0);
    define_reg('h01C, ACC_RO, '0, '0);
    define_reg('h020, ACC_RO, '0, '0);
    define_reg('h024, ACC_W1C, 32'h1F, '0);
    define_reg('h028, ACC_RW, 32'h1F, '0);
    define_reg('h02C, ACC_RO, '0, '0);
    for (int unsigned n = 0; n < 8; n++) define_reg('h030 + 4 * n, ACC_RO, '0, '0);
    for (int unsigned n = 0; n < 8; n++) define_reg('h050 + 4 * n, ACC_RO, '0, '0);
    define_reg('h080, ACC_PROGRAM, (GROUP_MASK << 16) | 32'h0000_1F7F, GROUP_MASK << 16);
    define_reg('h084, ACC_PROGRAM, 32'h0000_1FFF, 32'h0000_0010);
    define_reg('h088, ACC_PROGRAM, 32'h0000_0FFF, 32'h0000_0112);
    define_reg('h08C, ACC_PROGRAM, SHAPE_MASK, 32'h0024_9249 & SHAPE_MASK);
    define_reg('h090, ACC_PROGRAM, 32'h07FF_07FF, 32'h0001_0000);
    define_reg('h094, ACC_PROGRAM, 32'h01FF_FFFF, 32'h0001_0001);
    define_reg('h098, ACC_PROGRAM, 32'h01FF_FFFF, 32'h0001_0000);
    define_reg('h09C, ACC_PROGRAM, 32'h0000_001F, 32'h0000_0001);
    define_reg('h0A0, ACC_PROGRAM, 32'hFFFF_FFFF, 32'h0100_0100);
    define_reg('h0A4, ACC_PROGRAM, 32'h0000_FFFF, 32'h0000_0100);
    define_reg('h0A8, ACC_PROGRAM, 32'hFFFF_FFFF, 32'h0000_0000);
    for (int unsigned o = 'h0B0; o <= 'h0CC; o += 4) begin
      define_reg(o, ACC_PROGRAM, 32'h0000_0FFF, '0);
    end
    for (int unsigned n = 0; n < 4; n++) begin
      define_reg('h100 + 4 * n, ACC_PROGRAM, poly_word_mask(n), poly_word(n) & poly_word_mask(n));
    end
    define_reg('h070, ACC_RO, '0, '0);
    define_reg('h0D0, ACC_PROGRAM, 32'h0000_000F, 32'h0000_0001);
    define_reg('h0D4, ACC_PROGRAM, 32'h0000_00FF, 32'h0000_0001);
    define_reg('h0D8, ACC_PROGRAM, 32'h0000_00FF, '0);
    define_reg('h0DC, ACC_PROGRAM, 32'h0000_0FFF, '0);
    define_reg('h300, ACC_RO, '0, '0);
    define_reg('h304, ACC_RO, '0, '0);
    for (int unsigned n = 0; n < 4; n++) define_reg('h310 + 4 * n, ACC_RO, '0, '0);
    for (int unsigned j = 0; j < PHASES; j++) begin
      define_reg('h200 + 4 * j, ACC_PROGRAM, 32'h00FF_FFFF, '0);
      for (int unsigned w = 0; w < 2; w++) begin
        define_reg('h240 + 8 * j + 4 * w, ACC_PROGRAM, point_mask(TP_CTRL, w), '0);
        define_reg('h280 + 8 * j + 4 * w, ACC_PROGRAM, point_mask(TP_OBS, w), '0);
      end
    end
  endtask

  // Bits of mask word w that hold one of the build's points
  function automatic logic [31:0] point_mask(int unsigned points, int unsigned w);
    logic [31:0] mask = '0;
    for (int unsigned b = 0; b < 32; b++) mask[b] = (32 * w + b) < points;
    return mask;
  endfunction

  // Phase-table registers of phases the build does not have
  function automatic bit unmapped_phase(logic [15:0] addr);
    int unsigned offset = {addr[15:2], 2'b00};
    if (offset >= 'h200 && offset < 'h220) return (offset - 'h200) / 4 >= PHASES;
    if (offset >= 'h240 && offset < 'h2C0) return ((offset - 'h240) % 'h40) / 8 >= PHASES;
    return 1'b0;
  endfunction

  function automatic access_e access_of(logic [15:0] addr);
    int unsigned word = addr[15:2];
    if (addr >= 16'h8000) return ACC_NONE;
    if (word >= MODEL_WORDS) return ACC_NONE;
    return reg_access[word];
  endfunction

  function automatic int unsigned log2_store();
    int unsigned value = 0;
    while ((1 << value) < STORE_WORDS) value++;
    return value;
  endfunction

  // Read-only values of section 11.1 from the status input
  function automatic logic [31:0] read_only_value(int unsigned offset);
    logic [31:0] value = '0;
    case (offset)
      'h000: value = 32'h414D_4221;
      'h004: value = (32'(MAX_LEN) << 16) | 32'(CHAINS);
      'h008: value = (32'(CHANNELS) << 20) | (32'(GROUPS) << 16) | (32'(MISR_W) << 8) | 32'(PRPG_W);
      'h00C: begin
        value = (32'(log2_store()) << 28) | (32'(SE_PIPE) << 25) | (32'(INTERVALS) << 16) |
            32'(SEEDS);
      end
      'h014: begin
        value[0]     = status.busy;
        value[1]     = status.done;
        value[3:2]   = status.result;
        value[5:4]   = status.source == SRC_IJTAG ? 2'd0 : status.source[1:0];
        value[11:9]  = status.source;
        value[6]     = status.halted;
        value[7]     = status.paused;
        value[8]     = status.error;
        value[16:12] = status.state;
        value[20:17] = pending;
      end
      'h018: value = {status.fail_valid, 23'd0, status.fail_interval};
      'h01C: value = {status.interval, status.pattern};
      'h020: value = {16'd0, status.stalls};
      'h070: begin
        value = (32'(PWR_LIMIT) << 24) | (32'(TP_OBS) << 16) | (32'(TP_CTRL) << 8) | 32'(PHASES);
      end
      'h02C: value = {27'd0, status.err_overflow, status.err_count};
      'h300: begin
        value[0]    = bisect_result.busy;
        value[1]    = bisect_result.done;
        value[4:2]  = bisect_result.cause;
        value[12:8] = bisect_result.replays;
      end
      'h304: value = {bisect_result.cause == BISECT_FOUND, 7'd0, bisect_result.pattern};
      default: begin
        if (offset >= 'h310 && offset < 'h320) begin
          for (int unsigned b = 0; b < 32; b++) begin
            int unsigned bit_index = 32 * ((offset - 'h310) / 4) + b;
            value[b] = bit_index < MISR_W && bisect_result.signature[bit_index];
          end
        end
        if (offset >= 'h030 && offset < 'h050) value = status.err_log[(offset-'h030)/4];
        if (offset >= 'h050 && offset < 'h070) value = status.fail_map[32*((offset-'h050)/4)+:32];
      end
    endcase
    return value;
  endfunction

  function automatic logic [31:0] model_read(logic [15:0] addr);
    int unsigned offset = {addr[15:2], 2'b00};
    case (access_of(
      addr
    ))
      ACC_RO:              return read_only_value(offset);
      ACC_W1C:             return 32'(status.irq_status);
      ACC_RW, ACC_PROGRAM: return reg_value[offset/4];
      default:             return '0;
    endcase
  endfunction

  function automatic bit model_error(logic [15:0] addr, bit write, bit locked);
    case (access_of(
      addr
    ))
      ACC_NONE:    return 1'b1;
      ACC_RO:      return write;
      ACC_PROGRAM: return write && locked;
      default:     return 1'b0;
    endcase
  endfunction

  function automatic logic [31:0] strobe_mask(logic [3:0] strb);
    logic [31:0] mask = '0;
    for (int unsigned b = 0; b < 4; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
    return mask;
  endfunction

  // Shadow view: fields of section 11.1, groups beyond GROUPS forced to zero
  function automatic cfg_t model_cfg();
    cfg_t value = '0;
    logic [31:0] mode = reg_value['h080/4];
    logic [31:0] capture = reg_value['h088/4];
    logic [31:0] shape = reg_value['h08C/4];
    logic [31:0] hold = reg_value['h090/4];
    logic [31:0] patterns = reg_value['h094/4];
    logic [31:0] reseed = reg_value['h098/4];
    logic [31:0] timeout0 = reg_value['h0A0/4];
    value.topup               = mode[0];
    value.plain               = mode[1];
    value.divider             = mode[3:2];
    value.double_pulse        = mode[4];
    value.stagger             = mode[5];
    value.launch_on_shift     = mode[6];
    value.static_mask_enable  = mode[8];
    value.pattern_mask_enable = mode[9];
    value.dump_enable         = mode[10];
    value.stream_from_store   = mode[11];
    value.sig_unload          = mode[12];
    value.group_enable        = mode[23:16] & GROUP_MASK[7:0];
    value.length              = reg_value['h084/4][12:0];
    value.settle              = capture[3:0];
    value.dead                = capture[7:4];
    value.gap                 = capture[11:8];
    for (int unsigned g = 0; g < GROUPS; g++) value.k[g] = shape[3*g+:3];
    value.hold            = hold[10:0];
    value.stride          = hold[26:16];
    value.interval_length = patterns[15:0];
    value.intervals       = patterns[24:16];
    value.reseed_period   = reseed[15:0];
    value.seed_count      = reseed[24:16];
    value.channels        = reg_value['h09C/4][4:0];
    value.pwr_timeout     = timeout0[15:0];
    value.quiesce_timeout = timeout0[31:16];
    value.reset_timeout   = reg_value['h0A4/4][15:0];
    value.watchdog        = reg_value['h0A8/4];
    value.seed_base       = reg_value['h0B0/4][11:0];
    value.gold_base       = reg_value['h0B4/4][11:0];
    value.dump_base       = reg_value['h0B8/4][11:0];
    value.smask_base      = reg_value['h0BC/4][11:0];
    value.pmask_base      = reg_value['h0C0/4][11:0];
    value.pmask_count     = reg_value['h0C4/4][11:0];
    value.stream_base     = reg_value['h0C8/4][11:0];
    value.stream_words    = reg_value['h0CC/4][11:0];
    for (int unsigned n = 0; n < 4; n++) value.poly[32*n+:32] = reg_value[('h100/4)+n];
    value.pwr_units = reg_value['h0D4/4][7:0];
    value.tp.phases = reg_value['h0D0/4][3:0];
    value.bisect_interval = reg_value['h0D8/4][7:0];
    value.bisect_base     = reg_value['h0DC/4][11:0];
    for (int unsigned j = 0; j < PHASES; j++) begin
      value.tp.start[j] = reg_value[('h200/4)+j][23:0];
      value.tp.ctrl[j]  = {reg_value[('h244/4)+2*j], reg_value[('h240/4)+2*j]};
      value.tp.obs[j]   = {reg_value[('h284/4)+2*j], reg_value[('h280/4)+2*j]};
    end
    return value;
  endfunction

  // ==========================================================================
  // Bookkeeping
  // ==========================================================================

  int unsigned errors = 0;
  int unsigned cycle = 0;

  task automatic fail(string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);

    // A broken design fails every cycle, so stop rather than run on
    if (errors == 20) begin
      $display("FAIL amb_regs");
      $fatal(1);
    end
  endtask

  // Coverage of the cases the test must reach
  typedef enum int {
    COV_RESET_SWEEP,
    COV_FIRST_CYCLE_ACCESS,
    COV_RESET_MID_ACCESS,
    COV_UNMAPPED,
    COV_RO_WRITE,
    COV_LOCKED_WRITE,
    COV_PROGRAM_WRITE,
    COV_PARTIAL_STROBE_REG,
    COV_STORE_STROBE_ERROR,
    COV_STORE_BUSY_ERROR,
    COV_STORE_LOCK_RISE,
    COV_STORE_LOCK_FALL,
    COV_STORE_BEYOND,
    COV_STORE_READ,
    COV_STORE_WRITE,
    COV_STORE_CONTENTION,
    COV_STORE_BUS_CONTENTION,
    COV_STORE_THREE_WANT,
    COV_TDR_STORE,
    COV_TDR_ERROR,
    COV_CLIENT_STORE,
    COV_CLIENT_ERROR,
    COV_SAME_CYCLE_COMMIT,
    COV_SAME_CYCLE_SAME_REG,
    COV_THREE_WAY_COMMIT,
    COV_THREE_WAY_SAME_REG,
    COV_THREE_WAY_READ_BETWEEN,
    COV_CLIENT_WRITE_AFTER_READ,
    COV_START_MERGE_2,
    COV_START_MERGE_3,
    COV_START_MERGE_4,
    COV_CLIENT_START,
    COV_CLIENT_ABORT,
    COV_ABORT_MERGE,
    COV_CTRL_ALL_BITS,
    COV_SM_HIGH_AT_RESET,
    COV_W1C,
    COV_SHADOW_LOAD,
    COV_SHADOW_WITH_WRITE,
    COV_LOS_WRITTEN,
    COV_LOS_LANE_KEPT,
    COV_LOS_LOCKED,
    COV_LOS_SHADOW,
    COV_TP_WRITTEN,
    COV_TP_MASKED_BITS,
    COV_TP_UNMAPPED_PHASE,
    COV_TP_LOCKED,
    COV_TP_SHADOW,
    COV_BISECT_MERGE,
    COV_BISECT_WITH_START,
    COV_CLIENT_BISECT,
    COV_BISECT_SHADOW,
    COV_BISECT_LOCKED,
    COV_BISECT_SIG_READ,
    COV_INJECT_EVEN_APB,
    COV_INJECT_ODD_BUS,
    COV_INJECT_BOTH,
    COV_INJECT_APB_WAITING,
    COV_INJECT_REG,
    COV_INJECT_REG_REWRITTEN,
    COV_INJECT_REG_SECOND_PORT,
    COV_INJECT_SHADOW,
    COV_INJECT_SHADOW_REFUSED,
    COV_INJECT_ARMED_WHILE_USED,
    COV_INDEX_KEPT,
    COV_INDEX_TAKEN,
    COV_PORT_ERR_APB,
    COV_PORT_ERR_TDR,
    COV_PORT_ERR_CLIENT,
    COV_PROGRAM_PARITY_LOWEST,
    COV_TIMING_FAIL,
    COV_TIMING_DUMP_BASE,
    COV_PIPELINED_FAIL,
    COV_TP_SHADOW_FAIL,
    COV_HELD_IN_CHECK,
    COV_DUMP_BLOCK_HELD,
    COV_COUNT
  } cover_e;

  int unsigned covered[COV_COUNT];

  // Cases a build cannot reach: no address lies beyond a full window, no
  // phase beyond eight and no mask bit beyond 64 points
  function automatic bit unreachable(cover_e c);
    case (c)
      COV_STORE_BEYOND:      return STORE_WORDS == 4096;
      COV_TP_UNMAPPED_PHASE: return PHASES == 8;
      COV_TP_MASKED_BITS:    return TP_CTRL == 64 && TP_OBS == 64;
      default:               return 1'b0;
    endcase
  endfunction

  // ==========================================================================
  // Parity and injection model
  // ==========================================================================

  // Register indices with a compare of no register stage
  localparam int unsigned INDEX_MODE = 'h080 / 4;
  localparam int unsigned INDEX_CAPTURE = 'h088 / 4;
  localparam int unsigned INDEX_DUMP_BASE = 'h0B8 / 4;

  // Pending bits in CTRL order: even, odd, register, shadow
  localparam int unsigned PEND_EVEN = 0;
  localparam int unsigned PEND_ODD = 1;
  localparam int unsigned PEND_REG = 2;
  localparam int unsigned PEND_SHADOW = 3;

  bit                 parity_bit      [MODEL_WORDS];
  bit                 shadow_par      [MODEL_WORDS];
  bit                 shadow_image_par  [MODEL_WORDS];
  logic        [ 3:0] pending;
  logic        [ 3:0] pending_used;
  logic        [ 7:0] inject_index;
  bit                 shadow_taken;
  logic        [ 3:0] arm_slot        [SLOTS];
  bit                 index_slot_valid[SLOTS];
  logic        [ 7:0] index_slot      [SLOTS];
  int unsigned        program_writes  [$];
  bit                 apb_first;
  bit                 checking_prev;
  bit                 watch_q;
  bit                 dump_block_q;
  logic        [MODEL_WORDS-1:0] stage_q;
  reg_parity_t        shadow_report_q;
  reg_parity_t        program_report[2];
  err_report_t        port_err_expect;
  err_report_t        port_err_next;

  function automatic bit carries_parity(int unsigned index);
    return index < MODEL_WORDS && reg_access[index] == ACC_PROGRAM;
  endfunction

  function automatic bit is_timing(int unsigned index);
    return index == INDEX_MODE || index == INDEX_CAPTURE || index == INDEX_DUMP_BASE;
  endfunction

  // Lowest index of a set, as the parity reports carry it
  function automatic reg_parity_t lowest_of(logic [MODEL_WORDS-1:0] set);
    reg_parity_t value = '0;
    for (int i = MODEL_WORDS - 1; i >= 0; i--) begin
      if (set[i]) begin
        value.fail  = 1'b1;
        value.index = 8'(i);
      end
    end
    return value;
  endfunction

  // Registers whose stored parity differs from their read image
  function automatic logic [MODEL_WORDS-1:0] program_mismatch();
    logic [MODEL_WORDS-1:0] set = '0;
    for (int unsigned i = 0; i < MODEL_WORDS; i++) begin
      if (carries_parity(i)) set[i] = parity_bit[i] != ^reg_value[i];
    end
    return set;
  endfunction

  // Shadowed registers whose image no longer matches their shadow parity
  function automatic logic [MODEL_WORDS-1:0] shadow_mismatch();
    logic [MODEL_WORDS-1:0] set = '0;
    for (int unsigned i = 0; i < MODEL_WORDS; i++) begin
      if (carries_parity(i)) set[i] = shadow_par[i] != shadow_image_par[i];
    end
    return set;
  endfunction

  function automatic logic [MODEL_WORDS-1:0] timing_set();
    logic [MODEL_WORDS-1:0] set = '0;
    set[INDEX_MODE]      = 1'b1;
    set[INDEX_CAPTURE]   = 1'b1;
    set[INDEX_DUMP_BASE] = 1'b1;
    return set;
  endfunction

  task automatic reset_parity_model();
    for (int unsigned i = 0; i < MODEL_WORDS; i++) begin
      parity_bit[i]     = ^reg_reset[i];
      shadow_par[i]     = ^reg_reset[i];
      shadow_image_par[i] = ^reg_reset[i];
    end
    pending         = '0;
    inject_index    = '0;
    shadow_taken    = 1'b0;
    apb_first       = 1'b0;
    checking_prev   = 1'b0;
    watch_q         = 1'b0;
    dump_block_q    = 1'b0;
    stage_q         = '0;
    shadow_report_q = '0;
    program_report  = '{default: '0};
    port_err_expect = '0;
    port_err_next   = '0;
    for (int unsigned s = 0; s < SLOTS; s++) begin
      arm_slot[s]         = '0;
      index_slot_valid[s] = 1'b0;
    end
  endtask

  // Parity outputs of the current cycle, against the window of the model:
  // compared from the shadow load until busy falls, reported only outside
  // the configuration check, timing registers at once and the others two
  // cycles after the shadow shows the upset
  task automatic check_parity_outputs();
    logic [MODEL_WORDS-1:0] mismatch = shadow_mismatch();
    bit watch = watch_q && busy;
    bit acting = watch && status.state != SEQ_CHECK;
    reg_parity_t timing = lowest_of(mismatch & timing_set());
    bit expect_block = busy && (dump_block_q || (acting && mismatch[INDEX_DUMP_BASE]));
    reg_parity_t expect_pipe = shadow_report_q;

    expect_pipe.fail = acting && shadow_report_q.fail;
    if (program_parity != program_report[1]) begin
      fail($sformatf("program_parity_o %p, expected %p", program_parity, program_report[1]));
    end
    if (timing_fail != (acting && timing.fail) || (timing_fail && timing_index != timing.index)) begin
      fail($sformatf("shadow timing fail %0d index %h, expected %0d %h", timing_fail,
                     timing_index, acting && timing.fail, timing.index));
    end
    if (shadow_parity.fail != expect_pipe.fail ||
        (expect_pipe.fail && shadow_parity.index != expect_pipe.index)) begin
      fail($sformatf("shadow_parity_o %p, expected %p", shadow_parity, expect_pipe));
    end
    if (dump_block != expect_block) begin
      fail($sformatf("dump_block_o %0d, expected %0d", dump_block, expect_block));
    end
    if (port_err.valid != port_err_expect.valid ||
        (port_err.valid && port_err != port_err_expect)) begin
      fail($sformatf("port_err_o %p, expected %p", port_err, port_err_expect));
    end

    if (acting && timing.fail) covered[COV_TIMING_FAIL]++;
    if (acting && mismatch[INDEX_DUMP_BASE]) covered[COV_TIMING_DUMP_BASE]++;
    if (expect_pipe.fail) covered[COV_PIPELINED_FAIL]++;
    if (expect_pipe.fail && expect_pipe.index >= 8'h80) covered[COV_TP_SHADOW_FAIL]++;
    if (watch && status.state == SEQ_CHECK && mismatch != '0) covered[COV_HELD_IN_CHECK]++;
    if (dump_block_q && expect_block) covered[COV_DUMP_BLOCK_HELD]++;
    if ($countones(program_mismatch()) >= 2) covered[COV_PROGRAM_PARITY_LOWEST]++;

    // Pipeline state for the next cycle
    shadow_report_q = lowest_of(stage_q);
    stage_q         = watch ? mismatch & ~timing_set() : '0;
    dump_block_q    = expect_block;
    watch_q         = shadow_load || watch;
  endtask

  // Accepted programming writes of one cycle, in port order: each register
  // takes the parity of its new image, and a pending register injection
  // inverts the first one unless a later port wrote the same register
  task automatic settle_program_writes();
    bit rewritten = 1'b0;
    if (program_writes.size() == 0) return;
    foreach (program_writes[w]) parity_bit[program_writes[w]] = ^reg_value[program_writes[w]];
    if (pending[PEND_REG]) begin
      for (int w = 1; w < program_writes.size(); w++) begin
        if (program_writes[w] == program_writes[0]) rewritten = 1'b1;
      end
      if (!rewritten) parity_bit[program_writes[0]] = !parity_bit[program_writes[0]];
      pending_used[PEND_REG] = 1'b1;
      covered[COV_INJECT_REG]++;
      if (rewritten) covered[COV_INJECT_REG_REWRITTEN]++;
      if (program_writes.size() >= 2 && !rewritten) covered[COV_INJECT_REG_SECOND_PORT]++;
    end
    program_writes.delete();
  endtask

  // A store write takes the store bits when it is presented
  function automatic logic [1:0] take_store_bits(bit write);
    logic [1:0] bits = write ? pending[PEND_ODD:PEND_EVEN] : 2'b00;
    pending_used[PEND_ODD:PEND_EVEN] |= bits;
    return bits;
  endfunction

  // End of a cycle: the shadow load, the check step and the pending bits
  task automatic settle_injection();
    int unsigned next_slot = (cycle + 1) % SLOTS;
    bit passed = checking_prev && status.state == SEQ_HS_WAIT;

    // A passed check uses up the bit of the load before it, even in the
    // cycle of a new load
    if (shadow_taken && passed) begin
      pending_used[PEND_SHADOW] = 1'b1;
      covered[COV_INJECT_SHADOW]++;
    end
    if (shadow_load) begin
      for (int unsigned i = 0; i < MODEL_WORDS; i++) begin
        shadow_par[i]     = parity_bit[i] ^ (pending[PEND_SHADOW] && inject_index == 8'(i) &&
                                             carries_parity(i));
        shadow_image_par[i] = ^reg_value[i];
      end
      shadow_taken = pending[PEND_SHADOW];
    end else if (passed || !busy) begin
      if (shadow_taken && !passed) covered[COV_INJECT_SHADOW_REFUSED]++;
      shadow_taken = 1'b0;
    end
    checking_prev = status.state == SEQ_CHECK;

    if ((pending_used & arm_slot[next_slot]) != '0) covered[COV_INJECT_ARMED_WHILE_USED]++;
    pending = (pending & ~pending_used) | arm_slot[next_slot];
    if (index_slot_valid[next_slot]) inject_index = index_slot[next_slot];
    arm_slot[next_slot]         = '0;
    index_slot_valid[next_slot] = 1'b0;
    pending_used                = '0;
    port_err_expect             = port_err_next;
    port_err_next               = '0;

    program_report[1] = program_report[0];
    program_report[0] = lowest_of(program_mismatch());
  endtask

  // ==========================================================================
  // Model of the slave's engines
  // ==========================================================================

  // Bus ports: 0 the TDR, 1 the 1687 client. Sources of commands: 0 the
  // safety manager, 1 APB, 2 the TDR, 3 the client.
  localparam int unsigned BUS_PORTS = 2;
  localparam int unsigned SOURCES = 4;

  typedef struct {
    logic [15:0] addr;
    bit          write;
    logic [31:0] wdata;
    logic [3:0]  strb;
    logic [1:0]  inject;
  } op_t;

  typedef enum int {
    APB_FREE,
    APB_TAKEN,
    APB_STORE_WAIT,
    APB_ANSWER
  } apb_stage_e;

  typedef enum int {
    BUS_FREE,
    BUS_TAKEN,
    BUS_READ_STAGE,
    BUS_STORE_WAIT,
    BUS_ANSWER
  } bus_stage_e;

  apb_stage_e         apb_stage;
  op_t                apb_op;
  bit                 apb_window_error;
  bit                 apb_expect_error;
  logic        [31:0] apb_expect_rdata;
  int unsigned        apb_take_cycle;
  bit                 apb_take_busy;
  bit                 apb_locked;
  bit                 apb_port_free_at_take;

  bus_stage_e         bus_stage        [BUS_PORTS];
  op_t                bus_op           [BUS_PORTS];
  bit                 bus_expect_error [BUS_PORTS];
  logic        [31:0] bus_expect_rdata [BUS_PORTS];

  // Store port owner: 0 APB, 1 the TDR, 2 the client
  bit                 port_held;
  int unsigned        port_owner;

  bit                 sm_sampled;
  bit                 sm_start_prev;
  bit                 sm_abort_prev;

  cfg_t               shadow;
  logic        [IRQS-1:0] irq_enable_model;

  // Commands by cycle, one bit per source
  localparam int unsigned SLOTS = 8;
  logic [SOURCES-1:0] start_slot[SLOTS];
  logic [SOURCES-1:0] abort_slot[SLOTS];
  logic [SOURCES-1:0] clear_slot[SLOTS];
  logic [SOURCES-1:0] bisect_slot[SLOTS];
  logic [IRQS-1:0] irq_clear_slot[SLOTS];

  // Lane memory behind the store port
  logic [31:0] store_lanes[int];

  task automatic reset_model();
    apb_stage = APB_FREE;
    for (int b = 0; b < BUS_PORTS; b++) bus_stage[b] = BUS_FREE;
    port_held        = 1'b0;
    port_owner       = 0;
    sm_sampled       = 1'b0;
    irq_enable_model = '0;
    for (int unsigned i = 0; i < MODEL_WORDS; i++) reg_value[i] = reg_reset[i];
    shadow = model_cfg();
    reset_parity_model();
    for (int unsigned s = 0; s < SLOTS; s++) begin
      start_slot[s]     = '0;
      abort_slot[s]     = '0;
      clear_slot[s]     = '0;
      bisect_slot[s]    = '0;
      irq_clear_slot[s] = '0;
    end
  endtask

  function automatic bit tp_offset(int unsigned offset);
    return offset == 'h0D0 || (offset >= 'h200 && offset < 'h2C0);
  endfunction

  // One register access, performed in model order; returns the error
  function automatic bit model_commit(op_t op, int unsigned source);
    int unsigned offset = {op.addr[15:2], 2'b00};
    logic [31:0] mask;
    bit error = model_error(op.addr, op.write, busy);
    bit los_change = op.wdata[6] != reg_value['h080/4][6];
    if (offset == 'h080 && op.write && los_change) begin
      if (error) covered[COV_LOS_LOCKED]++;
      else if (op.strb[0]) covered[COV_LOS_WRITTEN]++;
      else covered[COV_LOS_LANE_KEPT]++;
    end
    if (unmapped_phase(op.addr)) covered[COV_TP_UNMAPPED_PHASE]++;
    if (tp_offset(offset) && op.write && error && access_of(op.addr) == ACC_PROGRAM) begin
      covered[COV_TP_LOCKED]++;
    end
    if ((offset == 'h0D8 || offset == 'h0DC) && op.write && error) covered[COV_BISECT_LOCKED]++;
    if (offset >= 'h310 && offset < 'h320 && !op.write) covered[COV_BISECT_SIG_READ]++;
    if (error || !op.write) return error;
    mask = strobe_mask(op.strb);
    case (access_of(
      op.addr
    ))
      ACC_PROGRAM: begin
        mask &= reg_mask[offset/4];
        if (tp_offset(offset)) begin
          covered[COV_TP_WRITTEN]++;
          if (offset >= 'h240 && (op.wdata & mask) != (op.wdata & strobe_mask(op.strb))) begin
            covered[COV_TP_MASKED_BITS]++;
          end
        end
        reg_value[offset/4] = (reg_value[offset/4] & ~mask) | (op.wdata & mask);
        program_writes.push_back(offset / 4);
        covered[COV_PROGRAM_WRITE]++;
        if (op.strb != 4'hF) covered[COV_PARTIAL_STROBE_REG]++;
      end
      ACC_RW: begin
        mask &= reg_mask[offset/4];
        reg_value[offset/4] = (reg_value[offset/4] & ~mask) | (op.wdata & mask);
        irq_enable_model = reg_value[offset/4][IRQS-1:0];
      end
      ACC_WO: begin
        if (op.strb[0]) begin
          int unsigned slot = (cycle + CMD_DELAY) % SLOTS;
          if (op.wdata[0]) start_slot[slot][source] = 1'b1;
          if (op.wdata[1]) abort_slot[slot][source] = 1'b1;
          if (op.wdata[2]) clear_slot[slot][source] = 1'b1;
          if (op.wdata[3]) bisect_slot[slot][source] = 1'b1;
          if (op.wdata[2:0] == 3'b111) covered[COV_CTRL_ALL_BITS]++;
          arm_slot[(cycle+CMD_DELAY+1)%SLOTS] |= op.wdata[7:4];
          if (op.wdata[7] && op.strb[1]) begin
            index_slot_valid[(cycle+CMD_DELAY+1)%SLOTS] = 1'b1;
            index_slot[(cycle+CMD_DELAY+1)%SLOTS]       = op.wdata[15:8];
            covered[COV_INDEX_TAKEN]++;
          end else if (op.wdata[7]) begin
            covered[COV_INDEX_KEPT]++;
          end
        end
      end
      ACC_W1C: begin
        if (op.strb[0]) begin
          irq_clear_slot[(cycle+1)%SLOTS] |= op.wdata[IRQS-1:0];
          covered[COV_W1C]++;
        end
      end
      default: ;
    endcase
    return 1'b0;
  endfunction

  function automatic bit in_window(logic [15:0] addr);
    return addr >= 16'h8000;
  endfunction

  function automatic bit beyond_store(logic [15:0] addr);
    return ((addr - 16'h8000) >> 3) >= STORE_WORDS;
  endfunction

  function automatic source_e first_source(logic [SOURCES-1:0] sources);
    if (sources[0]) return SRC_SM;
    if (sources[1]) return SRC_APB;
    if (sources[2]) return SRC_TDR;
    if (sources[3]) return SRC_IJTAG;
    return SRC_NONE;
  endfunction

  function automatic string bus_name(int b);
    return b == 0 ? "TDR" : "client";
  endfunction

  // ==========================================================================
  // Checks of one cycle
  // ==========================================================================

  task automatic check_reset_outputs();
    if (pready) fail("pready high in reset");
    if (bus_rsp[0].done) fail("TDR done in reset");
    if (bus_rsp[1].done) fail("client done in reset");
    if (cmd != '0) fail("command in reset");
    if (irq_clear != '0) fail("irq_clear in reset");
    if (irq_enable != '0) fail("irq_enable not reset");
    if (store_req.valid) fail("store request in reset");
    if (cfg !== shadow) fail("cfg_o differs from the reset shadow");
    if (program_parity != '0 || timing_fail || shadow_parity.fail || dump_block) begin
      fail("parity report in reset");
    end
    if (port_err.valid) fail("port error entry in reset");
  endtask

  task automatic check_outputs();
    int unsigned slot = cycle % SLOTS;
    cmd_t expect_cmd = '0;

    // APB answer
    if (pready != (apb_stage == APB_ANSWER)) begin
      fail($sformatf("pready %0d, expected %0d", pready, apb_stage == APB_ANSWER));
    end else if (pready) begin
      if (pslverr != apb_expect_error || prdata != apb_expect_rdata) begin
        fail($sformatf(
             "APB %s %h: pslverr %0d prdata %h, expected %0d %h",
             apb_op.write ? "write" : "read",
             apb_op.addr,
             pslverr,
             prdata,
             apb_expect_error,
             apb_expect_rdata
             ));
      end
    end

    // Bus port answers
    for (int b = 0; b < BUS_PORTS; b++) begin
      if (bus_rsp[b].done != (bus_stage[b] == BUS_ANSWER)) begin
        fail($sformatf(
             "%s done %0d, expected %0d", bus_name(b), bus_rsp[b].done, bus_stage[b] == BUS_ANSWER
             ));
      end else if (bus_rsp[b].done) begin
        if (bus_rsp[b].error != bus_expect_error[b] ||
            bus_rsp[b].rdata != bus_expect_rdata[b]) begin
          fail($sformatf(
               "%s %s %h: error %0d rdata %h, expected %0d %h",
               bus_name(b),
               bus_op[b].write ? "write" : "read",
               bus_op[b].addr,
               bus_rsp[b].error,
               bus_rsp[b].rdata,
               bus_expect_error[b],
               bus_expect_rdata[b]
               ));
        end
      end
    end

    // Commands
    expect_cmd.start        = start_slot[slot] != '0;
    expect_cmd.start_source = first_source(start_slot[slot]);
    expect_cmd.abort        = abort_slot[slot] != '0;
    expect_cmd.abort_source = first_source(abort_slot[slot]);
    expect_cmd.clear        = clear_slot[slot] != '0;
    expect_cmd.bisect        = bisect_slot[slot] != '0;
    expect_cmd.bisect_source = first_source(bisect_slot[slot]);
    if (cmd != expect_cmd) fail($sformatf("cmd_o %p, expected %p", cmd, expect_cmd));
    if ($countones(start_slot[slot]) >= 2) covered[COV_START_MERGE_2]++;
    if ($countones(start_slot[slot]) >= 3) covered[COV_START_MERGE_3]++;
    if ($countones(start_slot[slot]) == 4) covered[COV_START_MERGE_4]++;
    if ($countones(abort_slot[slot]) >= 2) covered[COV_ABORT_MERGE]++;
    if (expect_cmd.start_source == SRC_IJTAG) covered[COV_CLIENT_START]++;
    if (expect_cmd.abort_source == SRC_IJTAG) covered[COV_CLIENT_ABORT]++;
    if ($countones(bisect_slot[slot]) >= 2) covered[COV_BISECT_MERGE]++;
    if (expect_cmd.bisect && expect_cmd.start) covered[COV_BISECT_WITH_START]++;
    if (expect_cmd.bisect_source == SRC_IJTAG) covered[COV_CLIENT_BISECT]++;
    bisect_slot[slot] = '0;
    start_slot[slot] = '0;
    abort_slot[slot] = '0;
    clear_slot[slot] = '0;

    if (irq_clear != irq_clear_slot[slot]) begin
      fail($sformatf("irq_clear_o %b, expected %b", irq_clear, irq_clear_slot[slot]));
    end
    irq_clear_slot[slot] = '0;

    if (irq_enable != irq_enable_model) fail("irq_enable_o differs from IRQ_ENABLE");
    if (cfg !== shadow)
      fail($sformatf("cfg_o differs from the shadow model\n  %p\n  %p", cfg, shadow));
  endtask

  // The store port: owner keeps it until ready, a free port goes to APB,
  // then the TDR, then the client
  bit apb_store_answer;
  bit bus_store_answer[BUS_PORTS];

  task automatic check_store_port();
    bit wants[3];
    int unsigned owner;
    op_t op;
    logic [STORE_AW:0] lane;

    wants[0] = apb_stage == APB_STORE_WAIT && !apb_locked;
    for (int b = 0; b < BUS_PORTS; b++) wants[b+1] = bus_stage[b] == BUS_STORE_WAIT;
    apb_store_answer = 1'b0;
    for (int b = 0; b < BUS_PORTS; b++) bus_store_answer[b] = 1'b0;
    if (port_held) begin
      owner = port_owner;
    end else begin
      owner = 2;
      for (int o = 2; o >= 0; o--) if (wants[o]) owner = o;
    end
    if (!port_held && wants[0] && (wants[1] || wants[2])) covered[COV_STORE_CONTENTION]++;
    if (!port_held && wants[1] && wants[2]) covered[COV_STORE_BUS_CONTENTION]++;

    // The TDR and the client take the store bits when they get the port
    if (!port_held && owner != 0 && wants[owner]) begin
      bus_op[owner-1].inject = take_store_bits(bus_op[owner-1].write);
      if (bus_op[owner-1].inject[1]) covered[COV_INJECT_ODD_BUS]++;
      if (bus_op[owner-1].inject == 2'b11) covered[COV_INJECT_BOTH]++;
    end
    if (wants[0] && wants[1] && wants[2]) covered[COV_STORE_THREE_WANT]++;

    if (store_req.valid != wants[owner]) begin
      fail($sformatf("store request valid %0d, expected %0d", store_req.valid, wants[owner]));
      return;
    end
    if (!store_req.valid) begin
      if (store_rsp.ready) fail("store ready without a request");
      port_held = 1'b0;
      return;
    end

    op   = owner == 0 ? apb_op : bus_op[owner-1];
    lane = (STORE_AW + 1)'((op.addr - 16'h8000) >> 2);
    if (store_req.addr != lane || store_req.write != op.write ||
        (op.write && store_req.wdata != op.wdata)) begin
      fail($sformatf(
           "store request %p does not match %s access %h",
           store_req,
           owner == 0 ? "APB" : bus_name(owner - 1),
           op.addr
           ));
    end
    if (store_req.inject != (op.write ? op.inject : 2'b00)) begin
      fail($sformatf("store request inject %b, expected %b", store_req.inject, op.inject));
    end

    port_held  = !store_rsp.ready;
    port_owner = owner;
    if (!store_rsp.ready) return;

    if (!op.write && store_lanes.exists(
        int'(lane)
      ) && store_rsp.rdata != store_lanes[int'(lane)]) begin
      fail("store responder data lost");
    end
    if (op.write) store_lanes[int'(lane)] = op.wdata;

    // A read whose lane fails answers the lane as read with an error, and
    // its log entry leaves the port in the next cycle
    if (!op.write && store_rsp.error) begin
      port_err_next.valid  = 1'b1;
      port_err_next.code   = ERR_STORE_PARITY;
      port_err_next.source = owner == 0 ? SRC_APB : (owner == 1 ? SRC_TDR : SRC_IJTAG);
      port_err_next.detail = {3'b000, lane[0], 12'(lane >> 1)};
      covered[owner==0?COV_PORT_ERR_APB : (owner==1?COV_PORT_ERR_TDR : COV_PORT_ERR_CLIENT)]++;
    end
    if (owner != 0) begin
      bus_store_answer[owner-1] = 1'b1;
      bus_expect_error[owner-1] = !op.write && store_rsp.error;
      bus_expect_rdata[owner-1] = op.write ? '0 : store_rsp.rdata;
      covered[owner==1?COV_TDR_STORE : COV_CLIENT_STORE]++;
    end else begin
      apb_store_answer = 1'b1;
      apb_expect_error = !op.write && store_rsp.error;
      apb_expect_rdata = op.write ? '0 : store_rsp.rdata;
      covered[op.write?COV_STORE_WRITE : COV_STORE_READ]++;
      // The answer comes in the next cycle, so the wait states are cycle - take
      if (apb_port_free_at_take && (cycle - apb_take_cycle < 1 || cycle - apb_take_cycle > 7)) begin
        fail($sformatf("store access with %0d wait states", cycle - apb_take_cycle));
      end
    end
  endtask

  // ==========================================================================
  // Model step of one cycle
  // ==========================================================================

  task automatic model_cycle();
    apb_stage_e apb_next = apb_stage;
    bus_stage_e bus_next[BUS_PORTS];
    bit apb_commits = 1'b0;
    bit bus_commits[BUS_PORTS];
    bit read_between = 1'b0;

    // Answers of this cycle end the access
    if (apb_stage == APB_ANSWER) apb_next = APB_FREE;
    for (int b = 0; b < BUS_PORTS; b++) begin
      bus_next[b]    = bus_stage[b];
      bus_commits[b] = 1'b0;
      if (bus_stage[b] == BUS_ANSWER) bus_next[b] = BUS_FREE;
      if (bus_stage[b] == BUS_READ_STAGE) bus_next[b] = BUS_ANSWER;
    end

    // APB register access, then the TDR and client accesses of the same
    // cycle, each reading what the ones before it left
    if (apb_stage == APB_TAKEN) begin
      if (apb_window_error) begin
        apb_expect_error = 1'b1;
        apb_expect_rdata = '0;
      end else begin
        apb_expect_rdata = (apb_op.write || model_error(apb_op.addr, apb_op.write, busy)) ? '0 :
          model_read(apb_op.addr);
        apb_expect_error = model_commit(apb_op, 1);
        apb_commits = 1'b1;
        if (apb_expect_error) begin
          case (access_of(
            apb_op.addr
          ))
            ACC_NONE:    covered[COV_UNMAPPED]++;
            ACC_RO:      covered[COV_RO_WRITE]++;
            ACC_PROGRAM: covered[COV_LOCKED_WRITE]++;
            default:     ;
          endcase
        end
      end
      apb_next = APB_ANSWER;
    end

    for (int b = 0; b < BUS_PORTS; b++) begin
      if (bus_stage[b] != BUS_TAKEN) continue;
      if (in_window(bus_op[b].addr)) begin
        bus_expect_error[b] = beyond_store(bus_op[b].addr) || (bus_op[b].write && busy);
        bus_expect_rdata[b] = '0;
        bus_next[b] = bus_expect_error[b] ? BUS_READ_STAGE : BUS_STORE_WAIT;
      end else begin
        bus_expect_error[b] = model_error(bus_op[b].addr, bus_op[b].write, busy);
        bus_expect_rdata[b] = (bus_op[b].write || bus_expect_error[b]) ? '0 :
          model_read(bus_op[b].addr);
        void'(model_commit(bus_op[b], b + 2));
        bus_commits[b] = 1'b1;
        bus_next[b]    = BUS_READ_STAGE;
        if (b == 1 && bus_commits[0] && bus_op[0].addr[15:2] == bus_op[1].addr[15:2] &&
            !bus_expect_error[0] && !bus_expect_error[1]) begin
          if (bus_op[0].write && !bus_op[1].write) read_between = 1'b1;
          if (!bus_op[0].write && bus_op[1].write &&
              access_of(bus_op[1].addr) inside {ACC_RW, ACC_PROGRAM}) begin
            covered[COV_CLIENT_WRITE_AFTER_READ]++;
          end
        end
      end
      if (bus_expect_error[b]) covered[b==0?COV_TDR_ERROR : COV_CLIENT_ERROR]++;
    end

    if (apb_commits && bus_commits[0]) begin
      covered[COV_SAME_CYCLE_COMMIT]++;
      if (apb_op.addr[15:2] == bus_op[0].addr[15:2] && apb_op.write && bus_op[0].write) begin
        covered[COV_SAME_CYCLE_SAME_REG]++;
      end
    end
    if (apb_commits && bus_commits[0] && bus_commits[1]) begin
      covered[COV_THREE_WAY_COMMIT]++;
      if (apb_op.addr[15:2] == bus_op[0].addr[15:2] && apb_op.addr[15:2] == bus_op[1].addr[15:2] &&
          apb_op.write && bus_op[0].write && bus_op[1].write && !apb_expect_error) begin
        covered[COV_THREE_WAY_SAME_REG]++;
      end
    end
    if (read_between) covered[COV_THREE_WAY_READ_BETWEEN]++;
    settle_program_writes();

    // The shadow copy includes the writes of its own cycle
    if (shadow_load) begin
      cfg_t next = model_cfg();
      if ((apb_commits && apb_op.write) || (bus_commits[0] && bus_op[0].write) ||
          (bus_commits[1] && bus_op[1].write)) begin
        covered[COV_SHADOW_WITH_WRITE]++;
      end
      if (next != shadow) covered[COV_SHADOW_LOAD]++;
      if (next.launch_on_shift) covered[COV_LOS_SHADOW]++;
      if (next.tp != shadow.tp) covered[COV_TP_SHADOW]++;
      if (next.bisect_interval != shadow.bisect_interval) covered[COV_BISECT_SHADOW]++;
      shadow = next;
    end

    // A store write meets the lock in its first access cycle, where it is
    // performed. A locked one asks nothing of the store and answers next.
    apb_locked = apb_stage == APB_STORE_WAIT && apb_first && apb_op.write && busy;
    if (apb_stage == APB_STORE_WAIT && apb_first && apb_op.write && busy != apb_take_busy) begin
      covered[busy?COV_STORE_LOCK_RISE : COV_STORE_LOCK_FALL]++;
    end
    if (apb_locked) begin
      apb_first        = 1'b0;
      apb_expect_error = 1'b1;
      apb_expect_rdata = '0;
      apb_next         = APB_ANSWER;
      covered[COV_STORE_BUSY_ERROR]++;
    end

    // An APB store write takes the store bits in its first access cycle,
    // whether or not it gets the port in that cycle
    if (apb_stage == APB_STORE_WAIT && apb_first) begin
      apb_op.inject = take_store_bits(apb_op.write);
      apb_first = 1'b0;
      if (apb_op.inject[0]) covered[COV_INJECT_EVEN_APB]++;
      if (apb_op.inject != '0 && port_held && port_owner != 0) covered[COV_INJECT_APB_WAITING]++;
    end

    // Store port
    check_store_port();
    if (apb_store_answer) apb_next = APB_ANSWER;
    for (int b = 0; b < BUS_PORTS; b++) if (bus_store_answer[b]) bus_next[b] = BUS_ANSWER;

    // Takes
    if (apb_stage == APB_FREE && psel) begin
      apb_op.addr           = paddr;
      apb_op.write          = pwrite;
      apb_op.wdata          = pwdata;
      apb_op.strb           = pstrb;
      apb_op.inject         = '0;
      apb_take_cycle        = cycle;
      apb_take_busy         = busy;
      apb_port_free_at_take = !(port_held && port_owner != 0) && bus_stage[0] != BUS_STORE_WAIT &&
          bus_stage[1] != BUS_STORE_WAIT;
      apb_window_error      = 1'b0;
      apb_next              = APB_TAKEN;
      if (in_window(paddr)) begin
        apb_window_error = beyond_store(paddr) || (pwrite && pstrb != 4'hF);
        if (beyond_store(paddr)) covered[COV_STORE_BEYOND]++;
        else if (pwrite && pstrb != 4'hF) covered[COV_STORE_STROBE_ERROR]++;
        if (!apb_window_error) begin
          apb_next  = APB_STORE_WAIT;
          apb_first = 1'b1;
        end
      end
    end

    for (int b = 0; b < BUS_PORTS; b++) begin
      if (bus_stage[b] == BUS_FREE && bus_req[b].valid) begin
        bus_op[b].addr  = bus_req[b].addr;
        bus_op[b].write = bus_req[b].write;
        bus_op[b].wdata = bus_req[b].wdata;
        bus_op[b].strb  = 4'hF;
        bus_op[b].inject = '0;
        bus_next[b]     = BUS_TAKEN;
      end
    end

    // Safety-manager edges, from the second cycle after reset
    if (sm_sampled) begin
      if (sm_start && !sm_start_prev) start_slot[(cycle+1)%SLOTS][0] = 1'b1;
      if (sm_abort && !sm_abort_prev) abort_slot[(cycle+1)%SLOTS][0] = 1'b1;
    end else if (sm_start || sm_abort) begin
      covered[COV_SM_HIGH_AT_RESET]++;
    end
    sm_sampled    = 1'b1;
    sm_start_prev = sm_start;
    sm_abort_prev = sm_abort;

    apb_stage = apb_next;
    for (int b = 0; b < BUS_PORTS; b++) bus_stage[b] = bus_next[b];
    settle_injection();
  endtask

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  typedef enum int {
    MASTER_IDLE,
    MASTER_SETUP,
    MASTER_ACCESS
  } master_e;

  master_e     master;
  bit          sweep;
  int unsigned sweep_index;
  bit          first_after_reset;
  int unsigned reset_cycles;
  bit          bus_busy[BUS_PORTS];
  int unsigned store_wait;
  bit          store_counting;
  int unsigned busy_run;
  bit          align_sm;

  function automatic logic [15:0] pick_address();
    int unsigned r = rnd(100);
    logic [15:0] addr;
    if (r < 45) begin
      // MODE more often than the rest, for its lane cases
      addr = chance(5) ? 16'h0080 : 16'(mapped_offsets[rnd(mapped_offsets.size())]);
    end else if (r < 55) begin
      case (rnd(
        9
      ))
        0: addr = 16'h0074;
        1: addr = 16'h00AC;
        2: addr = 16'h00D4 + 16'(4 * rnd(11));
        3: addr = 16'h0110 + 16'(4 * rnd(60));
        4: addr = 16'h7FFC;
        5: addr = 16'h0200 + 16'(4 * rnd(16));
        6: addr = 16'h0240 + 16'(4 * rnd(32));
        7: addr = 16'h02C0 + 16'(4 * rnd(24));
        default: addr = 16'(4 * rnd('h2000));
      endcase
    end else if (r < 92 || STORE_WORDS == 4096) begin
      addr = 16'h8000 + 16'(4 * rnd(2 * STORE_WORDS));
    end else begin
      addr = 16'h8000 + 16'(8 * STORE_WORDS) + 16'(4 * rnd(2 * (4096 - STORE_WORDS)));
    end
    if (chance(15)) addr[1:0] = 2'(rnd(4));
    return addr;
  endfunction

  function automatic logic [31:0] pick_data(logic [15:0] addr);
    logic [31:0] data = 32'(rnd64());
    if (addr[15:2] == 14'h0004) begin
      // CTRL: mostly single commands, sometimes all four
      data = chance(70) ? (32'(1) << rnd(4)) : (chance(50) ? 32'hF : 32'(rnd64()));
      if (chance(35)) begin
        data = 32'(1) << (4 + rnd(4));
        // Arm a pending bit again now and then, so it can land as it is used
        if (pending != '0 && chance(50)) data[7:4] = pending;
        data[15:8] = chance(70) ? 8'(mapped_offsets[rnd(mapped_offsets.size())] / 4) : 8'(rnd(256));
      end
    end
    return data;
  endfunction

  task automatic drive_apb();
    logic [15:0] addr;
    bit          write;
    logic [31:0] data;
    logic [ 3:0] strb;

    if (master == MASTER_SETUP) begin
      penable <= 1'b1;
      master = MASTER_ACCESS;
      return;
    end
    if (master == MASTER_ACCESS && !pready) return;

    // Idle, or the transfer ended in this cycle
    master = MASTER_IDLE;
    psel    <= 1'b0;
    penable <= 1'b0;
    if (!rst_n && !first_after_reset) return;

    if (sweep) begin
      if (!first_after_reset && !chance(60)) return;
      addr  = 16'(mapped_offsets[sweep_index]);
      write = 1'b0;
      data  = 32'(rnd64());
      strb  = '0;
      sweep_index++;
      if (sweep_index == mapped_offsets.size()) begin
        sweep = 1'b0;
        covered[COV_RESET_SWEEP]++;
      end
      if (first_after_reset) covered[COV_FIRST_CYCLE_ACCESS]++;
    end else begin
      bit same;
      if (!chance(55)) return;
      addr  = chance(10) ? 16'h0010 : pick_address();
      write = chance(55);
      data  = pick_data(addr);
      strb  = write ? (chance(80) ? 4'hF : 4'(rnd64())) : 4'h0;

      // Shadow injection with the index byte left out, so the old index stays
      if (addr[15:2] == 14'h0004 && data[7] && chance(30)) strb = 4'b0001;

      // Line TDR and client accesses up with this one, so they commit
      // together, sometimes on the same register
      same = chance(30);
      if (addr[15:2] == 14'h0004 && write && chance(25)) begin
        // Starts from all three ports in one cycle
        data = 32'h1;
        strb = 4'hF;
        for (int b = 0; b < BUS_PORTS; b++) if (!bus_busy[b]) start_bus(b, addr, 1'b1, 32'h1);
      end else begin
        for (int b = 0; b < BUS_PORTS; b++) begin
          if (bus_busy[b] || !chance(30)) continue;
          if (same) start_bus(b, addr, b == 1 || chance(50), pick_data(addr));
          else if (addr[15:2] == 14'h0004 && chance(60)) start_bus(b, addr, 1'b1, pick_data(addr));
          else start_bus(b, pick_bus_address(), 1'b0, pick_data(addr));
        end
      end
    end

    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= data;
    pstrb   <= strb;
    pprot   <= 3'(rnd64());
    master = MASTER_SETUP;
  endtask

  function automatic logic [15:0] pick_bus_address();
    int unsigned r = rnd(100);
    if (r < 25) return 16'h0010;
    if (r < 35) return 16'h0024;
    return pick_address();
  endfunction

  // A write when asked for, else a write or a read
  task automatic start_bus(int b, logic [15:0] addr, bit write, logic [31:0] data);
    bus_req[b].valid <= 1'b1;
    bus_req[b].write <= write || chance(60);
    bus_req[b].addr  <= addr;
    bus_req[b].wdata <= data;
    bus_busy[b] = 1'b1;
  endtask

  task automatic drive_bus();
    for (int b = 0; b < BUS_PORTS; b++) begin
      if (!rst_n) begin
        bus_req[b].valid <= 1'b0;
        bus_busy[b] = 1'b0;
      end else if (bus_busy[b]) begin
        if (bus_rsp[b].done) begin
          bus_req[b].valid <= 1'b0;
          bus_busy[b] = 1'b0;
        end
      end else if (!sweep && chance(8)) begin
        logic [15:0] addr = pick_bus_address();
        start_bus(b, addr, 1'b0, pick_data(addr));
      end
    end
  endtask

  // Ready one to five cycles after a request is first seen
  task automatic drive_store();
    store_rsp.ready <= 1'b0;
    store_rsp.error <= 1'b0;
    if (!rst_n || !store_req.valid || store_rsp.ready) begin
      store_counting = 1'b0;
      return;
    end
    if (!store_counting) begin
      store_counting = 1'b1;
      store_wait = rnd(5);
    end
    if (store_wait == 0) begin
      int lane = int'(store_req.addr);
      store_counting = 1'b0;
      store_rsp.ready <= 1'b1;
      if (!store_lanes.exists(lane)) store_lanes[lane] = 32'(rnd64());
      store_rsp.rdata <= store_req.write ? 32'(rnd64()) : store_lanes[lane];
      store_rsp.error <= !store_req.write && chance(15);
    end else begin
      store_wait--;
    end
  endtask

  task automatic drive_session();
    // Busy runs, as the sequencer would hold it
    if (busy_run == 0) begin
      busy <= !busy;
      busy_run = busy ? 5 + rnd(40) : 5 + rnd(60);
    end else begin
      busy_run--;
    end
    shadow_load <= rst_n && chance(4);
    if (chance(6)) sm_start <= !sm_start;
    if (chance(4)) sm_abort <= !sm_abort;

    // Raise sm_start_i two cycles after a CTRL take, so its command meets the APB one
    if (align_sm) begin
      sm_start <= 1'b1;
      align_sm = 1'b0;
    end else if (apb_stage == APB_TAKEN && apb_op.addr[15:2] == 14'h0004 && chance(40)) begin
      sm_start <= 1'b0;
      align_sm = 1'b1;
    end

    if (chance(30)) begin
      status_t value;
      logic [$bits(status_t)-1:0] bits;
      for (int unsigned i = 0; i < $bits(status_t); i += 32) bits[i+:32] = 32'(rnd64());
      value = status_t'(bits);
      if (chance(80)) begin
        case (rnd(4))
          0:       value.state = SEQ_IDLE;
          1:       value.state = SEQ_CHECK;
          2:       value.state = SEQ_HS_WAIT;
          default: value.state = SEQ_LOAD;
        endcase
      end
      status <= value;
    end
    if (chance(30)) begin
      bisect_result_t value;
      logic [$bits(bisect_result_t)-1:0] bits;
      for (int unsigned i = 0; i < $bits(bisect_result_t); i += 32) bits[i+:32] = 32'(rnd64());
      value = bisect_result_t'(bits);
      if (chance(30)) value.cause = BISECT_FOUND;
      bisect_result <= value;
    end
  endtask

  // Testbench upset of one shadow flop, seen from the next cycle on. The
  // model flips the same bit of its shadow, and the image parity with it.
  task automatic upset_shadow();
    int unsigned b;
    int unsigned kind = rnd(7);
    int unsigned image_index[6] = '{INDEX_CAPTURE, INDEX_MODE, INDEX_DUMP_BASE, 'h084 / 4,
                                    'h0A8 / 4, 'h200 / 4};

    // A second flip of an image would hide the first, so image upsets go to
    // clean registers only
    if (kind < 6 && shadow_par[image_index[kind]] != shadow_image_par[image_index[kind]]) kind = 6;
    case (kind)
      0: begin
        b = rnd(4);
        dut.u_regfile.cfg_q.settle[b] = !dut.u_regfile.cfg_q.settle[b];
        shadow.settle[b] = !shadow.settle[b];
        shadow_image_par[INDEX_CAPTURE] = !shadow_image_par[INDEX_CAPTURE];
      end
      1: begin
        dut.u_regfile.cfg_q.dump_enable = !dut.u_regfile.cfg_q.dump_enable;
        shadow.dump_enable = !shadow.dump_enable;
        shadow_image_par[INDEX_MODE] = !shadow_image_par[INDEX_MODE];
      end
      2: begin
        b = rnd(STORE_AW);
        dut.u_regfile.cfg_q.dump_base[b] = !dut.u_regfile.cfg_q.dump_base[b];
        shadow.dump_base[b] = !shadow.dump_base[b];
        shadow_image_par[INDEX_DUMP_BASE] = !shadow_image_par[INDEX_DUMP_BASE];
      end
      3: begin
        b = rnd(LEN_W);
        dut.u_regfile.cfg_q.length[b] = !dut.u_regfile.cfg_q.length[b];
        shadow.length[b] = !shadow.length[b];
        shadow_image_par['h084/4] = !shadow_image_par['h084/4];
      end
      4: begin
        b = rnd(32);
        dut.u_regfile.cfg_q.watchdog[b] = !dut.u_regfile.cfg_q.watchdog[b];
        shadow.watchdog[b] = !shadow.watchdog[b];
        shadow_image_par['h0A8/4] = !shadow_image_par['h0A8/4];
      end
      5: begin
        b = rnd(PATTERN_W);
        dut.u_regfile.u_phase_table.shadow_q.start[0][b] =
            !dut.u_regfile.u_phase_table.shadow_q.start[0][b];
        shadow.tp.start[0][b] = !shadow.tp.start[0][b];
        shadow_image_par['h200/4] = !shadow_image_par['h200/4];
      end
      default: begin
        int unsigned index;
        case (rnd(6))
          0:       index = INDEX_MODE;
          1:       index = INDEX_CAPTURE;
          2:       index = INDEX_DUMP_BASE;
          3:       index = 'h0DC / 4;
          4:       index = 'h100 / 4;
          default: index = 'h090 / 4;
        endcase
        dut.u_regfile.shadow_parity_q[index] = !dut.u_regfile.shadow_parity_q[index];
        shadow_par[index] = !shadow_par[index];
      end
    endcase
  endtask

  // Reset is asserted and released half a cycle away from the clock edge
  always @(negedge clk) begin
    if (reset_cycles != 0) begin
      rst_n <= 1'b0;
      reset_cycles--;
    end else begin
      rst_n <= 1'b1;
    end
  end

  // ==========================================================================
  // Main loop
  // ==========================================================================

  bit in_reset_prev;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_model();
      check_reset_outputs();
      if (master != MASTER_IDLE && !in_reset_prev) covered[COV_RESET_MID_ACCESS]++;
      sweep         = 1'b1;
      sweep_index   = 0;
      in_reset_prev = 1'b1;
      align_sm      = 1'b0;

      // The master either keeps its transfer or abandons it
      if (master != MASTER_IDLE && chance(50)) begin
        master = MASTER_IDLE;
        psel    <= 1'b0;
        penable <= 1'b0;
      end

      // Reset ends at the next falling edge, so the next cycle is the first after it
      first_after_reset = reset_cycles == 0;
      drive_apb();
      first_after_reset = 1'b0;
    end else begin
      check_outputs();
      check_parity_outputs();
      model_cycle();
      if (!shadow_load && chance(3)) upset_shadow();
      in_reset_prev = 1'b0;
      drive_apb();

      // Reset in mid-traffic
      if (rnd(1500) == 0) reset_cycles = 1 + rnd(3);
    end
    drive_bus();
    drive_store();
    drive_session();
    cycle++;
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    longint unsigned seed = 1;
    bit missing = 1'b0;
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    rnd_seed(64'h9E37_79B9_7F4A_7C15 ^ (seed * 64'hD1B5_4A32_D192_ED03));

    build_map();
    reset_model();
    psel          = 1'b0;
    penable       = 1'b0;
    pwrite        = 1'b0;
    paddr         = '0;
    pwdata        = '0;
    pstrb         = '0;
    pprot         = '0;
    bus_req[0]    = '0;
    bus_req[1]    = '0;
    sm_start      = 1'b1;
    sm_abort      = 1'b0;
    busy          = 1'b0;
    busy_run      = 10;
    shadow_load   = 1'b0;
    status        = '0;
    bisect_result = '0;
    store_rsp     = '0;
    master        = MASTER_IDLE;
    reset_cycles  = 3;
    in_reset_prev = 1'b1;
    for (int c = 0; c < COV_COUNT; c++) covered[c] = 0;

    // A falling edge before the first clock edge resets the flops
    #0.2 rst_n = 1'b0;

    repeat (CYCLES) @(posedge clk);
    @(negedge clk);

    for (int c = 0; c < COV_COUNT; c++) begin
      $display("  %-24s %0d", cover_e'(c), covered[c]);
      if (covered[c] == 0 && !unreachable(cover_e'(c))) begin
        $display("ERROR: case %s never reached", cover_e'(c));
        missing = 1'b1;
      end
    end
    $display("cycles %0d, errors %0d, merges %0d/%0d/%0d, three-way commits %0d, resets %0d",
             cycle, errors, covered[COV_START_MERGE_2], covered[COV_START_MERGE_3],
             covered[COV_START_MERGE_4], covered[COV_THREE_WAY_COMMIT], covered[COV_RESET_SWEEP]);
    if (errors == 0 && !missing) begin
      $display("PASS amb_regs");
    end else begin
      $display("FAIL amb_regs");
      $fatal(1);
    end
    $finish;
  end

endmodule
