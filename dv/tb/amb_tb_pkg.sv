// ============================================================================
// amb_tb_pkg.sv : top-level testbench classes and helpers
// ============================================================================

// Build defaults, overridden per build configuration
`ifndef AMB_CHAINS
  `define AMB_CHAINS 256
`endif
`ifndef AMB_MAX_LEN
  `define AMB_MAX_LEN 512
`endif
`ifndef AMB_PRPG_W
  `define AMB_PRPG_W 64
`endif
`ifndef AMB_MISR_W
  `define AMB_MISR_W 64
`endif
`ifndef AMB_GROUPS
  `define AMB_GROUPS 8
`endif
`ifndef AMB_CHANNELS
  `define AMB_CHANNELS 8
`endif
`ifndef AMB_SEEDS
  `define AMB_SEEDS 64
`endif
`ifndef AMB_INTERVALS
  `define AMB_INTERVALS 64
`endif
`ifndef AMB_STORE_WORDS
  `define AMB_STORE_WORDS 512
`endif
`ifndef AMB_SINGLE_CHAIN_GROUP
  `define AMB_SINGLE_CHAIN_GROUP 0
`endif
`ifndef AMB_SE_PIPE
  `define AMB_SE_PIPE 2
`endif
`ifndef AMB_PHASES
  `define AMB_PHASES 4
`endif
`ifndef AMB_TP_CTRL
  `define AMB_TP_CTRL 16
`endif
`ifndef AMB_TP_OBS
  `define AMB_TP_OBS 16
`endif
`ifndef AMB_PWR_LIMIT
  `define AMB_PWR_LIMIT 255
`endif

// ============================================================================
// APB bus
// ============================================================================

interface amb_apb_if (
  input logic clk,
  input logic rst_n
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0]  pstrb;
  logic [2:0]  pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  longint      cycle;
endinterface

package amb_tb_pkg;

  import amb_pkg::*;

  // ==========================================================================
  // Build
  // ==========================================================================

  localparam int unsigned CHAINS      = `AMB_CHAINS;
  localparam int unsigned MAX_LEN     = `AMB_MAX_LEN;
  localparam int unsigned PRPG_W      = `AMB_PRPG_W;
  localparam int unsigned MISR_W      = `AMB_MISR_W;
  localparam int unsigned GROUPS      = `AMB_GROUPS;
  localparam int unsigned CHANNELS    = `AMB_CHANNELS;
  localparam int unsigned SEEDS       = `AMB_SEEDS;
  localparam int unsigned INTERVALS   = `AMB_INTERVALS;
  localparam int unsigned STORE_WORDS = `AMB_STORE_WORDS;
  localparam int unsigned SE_PIPE     = `AMB_SE_PIPE;
  localparam int unsigned PHASES      = `AMB_PHASES;
  localparam int unsigned TP_CTRL     = `AMB_TP_CTRL;
  localparam int unsigned TP_OBS      = `AMB_TP_OBS;
  localparam int unsigned PWR_LIMIT   = `AMB_PWR_LIMIT;

  localparam int unsigned SW = (PRPG_W + 63) / 64;
  localparam int unsigned MW = (MISR_W + 63) / 64;
  localparam int unsigned CW = (CHAINS + 63) / 64;

  localparam int unsigned CLOCK_PS = 3125;

  // Copies of store words held by the readers, reached by parity upsets
  typedef enum int unsigned {
    BUFFER_SEED,
    BUFFER_HEADER,
    BUFFER_MASK_STAGE,
    BUFFER_MASK_IN_USE,
    BUFFER_GOLD,
    BUFFER_STREAM,
    BUFFER_CHANNEL_WORD,
    BUFFERS
  } buffer_e;

  function automatic string buffer_name(buffer_e buffer);
    case (buffer)
      BUFFER_SEED:         return "seed buffer";
      BUFFER_HEADER:       return "mask-list header";
      BUFFER_MASK_STAGE:   return "mask stage";
      BUFFER_MASK_IN_USE:  return "mask in use";
      BUFFER_GOLD:         return "golden register";
      BUFFER_STREAM:       return "stream word";
      default:             return "channel word";
    endcase
  endfunction

  // ID register of release 2.1
  localparam logic [31:0] SPEC_ID = 32'h414D_4221;

  // Active channels a top-up session may use
  localparam int unsigned CHANNEL_LIMIT = CHANNELS < PRPG_W - 16 ? CHANNELS : PRPG_W - 16;

  // Channel words the block may hold ahead of the ticks
  localparam int unsigned CHAN_BUFFER = 8;

  function automatic longint binomial(int unsigned n, int unsigned k);
    longint value = 1;
    if (k > n) return 0;
    for (int unsigned i = 0; i < k; i++) value = value * (n - i) / (i + 1);
    return value;
  endfunction

  // Visible span V of the top-up taps, from the phase-shifter tap span M
  function automatic int unsigned topup_visible();
    int unsigned taps;
    int unsigned shape;
    int unsigned span;
    int unsigned upper;
    for (taps = 3; taps < 7; taps += 2) begin
      if (binomial(PRPG_W - 8, taps - 1) >= 2 * CHAINS) break;
    end
    shape = taps - 1;
    while (binomial(shape, taps - 1) < 2 * CHAINS) shape++;
    span  = shape + 7;
    upper = PRPG_W - 1 - span;
    if (CHAINS < upper) upper = CHAINS;
    if (span + 1 < upper) upper = span + 1;
    return span + 1 + upper;
  endfunction

  localparam int unsigned TOPUP_VISIBLE = topup_visible();

  typedef bit [CHAINS-1:0]   chain_vec_t;
  typedef bit [GROUPS-1:0]   group_vec_t;
  typedef bit [MISR_W-1:0]   sig_t;
  typedef bit [PRPG_W-1:0]   seed_t;
  typedef bit [63:0]         word_t;
  typedef bit [TP_CTRL-1:0]  tp_ctrl_t;
  typedef bit [TP_OBS-1:0]   tp_obs_t;

  // One group at chain 0 holding a single chain, the others spread evenly
  function automatic group_first_t tb_group_first();
    group_first_t first;
    first = even_group_first(CHAINS, GROUPS);
    if (`AMB_SINGLE_CHAIN_GROUP != 0 && GROUPS > 1) begin
      for (int unsigned g = 1; g < MAX_GROUPS; g++) begin
        if (g < GROUPS) first[g] = CHAIN_W'(1 + ((g - 1) * (CHAINS - 1)) / (GROUPS - 1));
        else first[g] = CHAIN_W'(CHAINS);
      end
    end
    return first;
  endfunction

  localparam group_first_t GROUP_FIRST = tb_group_first();

  function automatic int unsigned tb_group_of(int unsigned chain);
    return group_of(chain, GROUP_FIRST, GROUPS);
  endfunction

  // ==========================================================================
  // Scan-port commands
  // ==========================================================================

  typedef enum int unsigned {
    PORT_TDR,
    PORT_CLIENT
  } scan_port_e;

  localparam int unsigned SCAN_PORTS = 2;

  // A TDR or 1687 client command decoded at the pins, with the cycle in
  // which TCK fell in its update and the cycle in which it is performed
  typedef struct packed {
    scan_port_e  port;
    logic        write;
    logic [15:0] address;
    logic [31:0] data;
    longint      update;
    longint      performed;
  } scan_command_t;

  // ==========================================================================
  // Error accounting
  // ==========================================================================

  int unsigned error_count;
  int unsigned error_limit = 20;
  string       test_name = "none";

  function automatic void tb_error(string message);
    error_count++;
    if (error_count <= error_limit) $display("[%0t] ERROR %s: %s", $time, test_name, message);
    if (error_count == error_limit) $display("[%0t] further errors not printed", $time);
  endfunction

  function automatic void tb_note(string message);
    $display("[%0t] %s: %s", $time, test_name, message);
  endfunction

  // Summary line and verdict of the test, then the end of the simulation
  function automatic void tb_finish(string summary);
    $display("[%0t] %s: %s, %0d errors", $time, test_name, summary, error_count);
    if (error_count == 0) $display("PASS %s", test_name);
    else $display("FAIL %s (%0d errors)", test_name, error_count);
    $finish;
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  typedef bit [1023:0] dpi_chains_t;
  typedef bit [127:0]  dpi_wide_t;

  import "DPI-C" function int amb_dpi_new(input int chains, input int max_len, input int prpg_w,
                                          input int misr_w, input int groups, input int channels,
                                          input int seeds, input int intervals,
                                          input int store_words);
  import "DPI-C" function int amb_dpi_set_group_first(input int h, input int group,
                                                      input int first_chain);
  import "DPI-C" function void amb_dpi_reset(input int h);
  import "DPI-C" function int amb_dpi_reg_write(input int h, input int addr,
                                                input int unsigned data);
  import "DPI-C" function int unsigned amb_dpi_reg_read(input int h, input int addr);
  import "DPI-C" function void amb_dpi_store_write(input int h, input int word,
                                                   input int unsigned lo, input int unsigned hi);
  import "DPI-C" function void amb_dpi_store_write_lane(input int h, input int word, input int lane,
                                                        input int unsigned data);
  import "DPI-C" function int amb_dpi_config_check(input int h);
  import "DPI-C" function int amb_dpi_session_start(input int h);
  import "DPI-C" function int amb_dpi_set_tp_build(input int h, input int phases,
                                                   input int tp_ctrl, input int tp_obs);
  import "DPI-C" function int amb_dpi_set_pwr_limit(input int h, input int pwr_limit);
  import "DPI-C" function int amb_dpi_tp_phase(input int h, input int pattern);
  import "DPI-C" function int unsigned amb_dpi_tp_enable(input int h, input int kind,
                                                         input int pattern, input int word);
  import "DPI-C" function int amb_dpi_next_tick(input int h, output dpi_chains_t scan_in,
                                                output dpi_chains_t shift_en);
  import "DPI-C" function int amb_dpi_tick_info(input int h, input int field);
  import "DPI-C" function int amb_dpi_observe(input int h, input dpi_chains_t scan_out,
                                              output bit [15:0] chan_out);
  import "DPI-C" function void amb_dpi_last_slice(input int h, output dpi_chains_t slice);
  import "DPI-C" function int amb_dpi_patterns(input int h);
  import "DPI-C" function int amb_dpi_session_active(input int h);
  import "DPI-C" function int amb_dpi_intervals_done(input int h);
  import "DPI-C" function int amb_dpi_signature(input int h, input int interval,
                                                output dpi_wide_t signature);
  import "DPI-C" function int amb_dpi_golden_match(input int h, input int interval);
  import "DPI-C" function int amb_dpi_fail_interval(input int h);
  import "DPI-C" function int amb_dpi_prefix_signature(input int h, input int interval,
                                                       input int prefix, output dpi_wide_t signature);
  import "DPI-C" function int amb_dpi_bisect_check(input int h);
  import "DPI-C" function int amb_dpi_bisect_start(input int h);
  import "DPI-C" function void amb_dpi_bisect_stop(input int h, input int cause);
  import "DPI-C" function int amb_dpi_bisect_cause(input int h);
  import "DPI-C" function int amb_dpi_bisect_replays(input int h);
  import "DPI-C" function int amb_dpi_bisect_pattern(input int h);
  import "DPI-C" function void amb_dpi_bisect_signature(input int h, output dpi_wide_t signature);
  import "DPI-C" function int amb_dpi_replay_verdict(input int h, output int prefix,
                                                     output dpi_wide_t signature);
  import "DPI-C" function int amb_dpi_bisect_predict(input int h, output int replays,
                                                     output int pattern, output dpi_wide_t signature);
  import "DPI-C" function int amb_dpi_words_per_load(input int h);
  import "DPI-C" function int amb_dpi_chan_push(input int h, input int unsigned word);
  import "DPI-C" function int amb_dpi_chan_consumed(input int h);
  import "DPI-C" function int amb_dpi_warmup(input int h);
  import "DPI-C" function int unsigned amb_dpi_sig_word(input int h, input int interval,
                                                        input int index);
  import "DPI-C" function void amb_dpi_cube_clear(input int h);
  import "DPI-C" function int amb_dpi_cube_set(input int h, input int tick, input int chain,
                                               input int value);
  import "DPI-C" function int amb_dpi_cube_solve(input int h);
  import "DPI-C" function int unsigned amb_dpi_cube_word(input int h, input int index);

  localparam int INFO_LOAD         = 0;
  localparam int INFO_PASS         = 1;
  localparam int INFO_TICK         = 2;
  localparam int INFO_OBSERVE      = 3;
  localparam int INFO_INTERVAL_END = 4;
  localparam int INFO_INTERVAL     = 5;
  localparam int INFO_SEED         = 6;
  localparam int INFO_HELD         = 7;
  localparam int INFO_WARMUP       = 8;
  localparam int INFO_FIRST        = 9;
  localparam int INFO_LAST         = 10;
  localparam int INFO_REPLAY       = 11;
  localparam int INFO_PREFIX       = 12;

  localparam int MODEL_OK        = 1;
  localparam int MODEL_END       = 0;
  localparam int MODEL_NO_STREAM = -3;

  typedef struct {
    int         load;
    int         pass;
    int         index;
    bit         observe;
    bit         interval_end;
    int         interval;
    bit         first;
    bit         last;
    int         replay;
    int         prefix;
    chain_vec_t scan_in;
    chain_vec_t shift_en;
  } model_tick_t;

  // Expected result of a bisection run
  typedef struct {
    bisect_cause_e cause;
    int            replays;
    int            pattern;
    sig_t          signature;
  } bisect_outcome_t;

  // One model instance that follows the block's registers and store
  class amb_model;
    int                  handle;
    bit [CHANNELS-1:0]   chan_out;

    function new();
      handle = amb_dpi_new(CHAINS, MAX_LEN, PRPG_W, MISR_W, GROUPS, CHANNELS, SEEDS, INTERVALS,
                           STORE_WORDS);
      if (handle < 0) $fatal(1, "reference model refused the build parameters");
      for (int unsigned g = 0; g < GROUPS; g++) begin
        if (amb_dpi_set_group_first(handle, g, int'(GROUP_FIRST[g])) != 0) begin
          $fatal(1, "reference model refused the first chain of group %0d", g);
        end
      end
      if (amb_dpi_set_tp_build(handle, PHASES, TP_CTRL, TP_OBS) != 0) begin
        $fatal(1, "reference model refused the test-point parameters");
      end
      if (amb_dpi_set_pwr_limit(handle, PWR_LIMIT) != 0) begin
        $fatal(1, "reference model refused PWR_LIMIT");
      end
    endfunction

    function void reset();
      amb_dpi_reset(handle);
    endfunction

    function void reg_write(bit [15:0] address, bit [31:0] data);
      if (address >= 16'h0080 && address < 16'h0300) void'(amb_dpi_reg_write(handle, address, data));
    endfunction

    function void store_write(int unsigned word, word_t data);
      amb_dpi_store_write(handle, word, data[31:0], data[63:32]);
    endfunction

    function int config_check();
      return amb_dpi_config_check(handle);
    endfunction

    function int start();
      return amb_dpi_session_start(handle);
    endfunction

    function int next_tick(output model_tick_t tick);
      dpi_chains_t scan_in;
      dpi_chains_t shift_en;
      int          status = amb_dpi_next_tick(handle, scan_in, shift_en);
      tick.scan_in      = scan_in[CHAINS-1:0];
      tick.shift_en     = shift_en[CHAINS-1:0];
      tick.load         = amb_dpi_tick_info(handle, INFO_LOAD);
      tick.pass         = amb_dpi_tick_info(handle, INFO_PASS);
      tick.index        = amb_dpi_tick_info(handle, INFO_TICK);
      tick.observe      = amb_dpi_tick_info(handle, INFO_OBSERVE) != 0;
      tick.interval_end = amb_dpi_tick_info(handle, INFO_INTERVAL_END) != 0;
      tick.interval     = amb_dpi_tick_info(handle, INFO_INTERVAL);
      tick.first        = amb_dpi_tick_info(handle, INFO_FIRST) != 0;
      tick.last         = amb_dpi_tick_info(handle, INFO_LAST) != 0;
      tick.replay       = amb_dpi_tick_info(handle, INFO_REPLAY);
      tick.prefix       = amb_dpi_tick_info(handle, INFO_PREFIX);
      return status;
    endfunction

    // Returns the slice after the drop vector
    function chain_vec_t observe(chain_vec_t scan_out);
      dpi_chains_t value = '0;
      dpi_chains_t slice;
      bit [15:0]   chan_word;
      value[CHAINS-1:0] = scan_out;
      void'(amb_dpi_observe(handle, value, chan_word));
      amb_dpi_last_slice(handle, slice);
      this.chan_out = chan_word[CHANNELS-1:0];
      return slice[CHAINS-1:0];
    endfunction

    function int patterns();
      return amb_dpi_patterns(handle);
    endfunction

    // Test-point phase and enables of pattern p in the started session
    function int tp_phase(int pattern);
      return amb_dpi_tp_phase(handle, pattern);
    endfunction

    function tp_ctrl_t tp_ctrl(int pattern);
      return tp_ctrl_t'({amb_dpi_tp_enable(handle, 0, pattern, 1),
                         amb_dpi_tp_enable(handle, 0, pattern, 0)});
    endfunction

    function tp_obs_t tp_obs(int pattern);
      return tp_obs_t'({amb_dpi_tp_enable(handle, 1, pattern, 1),
                        amb_dpi_tp_enable(handle, 1, pattern, 0)});
    endfunction

    function bit active();
      return amb_dpi_session_active(handle) != 0;
    endfunction

    function int intervals_done();
      return amb_dpi_intervals_done(handle);
    endfunction

    function sig_t signature(int interval);
      dpi_wide_t value;
      if (amb_dpi_signature(handle, interval, value) != 0) begin
        tb_error($sformatf("model has no signature for interval %0d", interval));
      end
      return value[MISR_W-1:0];
    endfunction

    function int golden_match(int interval);
      return amb_dpi_golden_match(handle, interval);
    endfunction

    function int words_per_load();
      return amb_dpi_words_per_load(handle);
    endfunction

    // Bisection: prefix signatures of the last session, runs and their results
    function sig_t prefix_signature(int interval, int prefix);
      dpi_wide_t value;
      if (amb_dpi_prefix_signature(handle, interval, prefix, value) != 0) begin
        tb_error($sformatf("model has no prefix %0d of interval %0d", prefix, interval));
      end
      return value[MISR_W-1:0];
    endfunction

    function int bisect_check();
      return amb_dpi_bisect_check(handle);
    endfunction

    function int bisect_start();
      return amb_dpi_bisect_start(handle);
    endfunction

    function void bisect_stop(bisect_cause_e cause);
      amb_dpi_bisect_stop(handle, int'(cause));
    endfunction

    function bisect_outcome_t bisect_result();
      bisect_outcome_t outcome;
      dpi_wide_t       value;
      amb_dpi_bisect_signature(handle, value);
      outcome.cause     = bisect_cause_e'(amb_dpi_bisect_cause(handle));
      outcome.replays   = amb_dpi_bisect_replays(handle);
      outcome.pattern   = amb_dpi_bisect_pattern(handle);
      outcome.signature = value[MISR_W-1:0];
      return outcome;
    endfunction

    // Verdict of the last compared replay, -1 before the first
    function int replay_verdict(output int prefix, output sig_t signature);
      dpi_wide_t value;
      int        verdict = amb_dpi_replay_verdict(handle, prefix, value);
      signature = value[MISR_W-1:0];
      return verdict;
    endfunction

    // Result that the last session's prefixes give against the table in the store
    function bisect_outcome_t bisect_predict();
      bisect_outcome_t outcome;
      dpi_wide_t       value;
      int              replays;
      int              pattern;
      int              cause = amb_dpi_bisect_predict(handle, replays, pattern, value);
      if (cause < 0) tb_error("model cannot predict the run from its last session");
      outcome.cause     = bisect_cause_e'(cause < 0 ? 0 : cause);
      outcome.replays   = replays;
      outcome.pattern   = pattern;
      outcome.signature = value[MISR_W-1:0];
      return outcome;
    endfunction

    function void chan_push(bit [31:0] word);
      void'(amb_dpi_chan_push(handle, word));
    endfunction

    function int fail_interval();
      return amb_dpi_fail_interval(handle);
    endfunction

    function int warmup();
      return amb_dpi_warmup(handle);
    endfunction

    function int chan_consumed();
      return amb_dpi_chan_consumed(handle);
    endfunction

    function bit [CHANNELS-1:0] sig_word(int interval, int index);
      return CHANNELS'(amb_dpi_sig_word(handle, interval, index));
    endfunction

    // Cube solver, on the registers the model holds
    function void cube_clear();
      amb_dpi_cube_clear(handle);
    endfunction

    function void cube_set(int tick, int chain, bit value);
      void'(amb_dpi_cube_set(handle, tick, chain, int'(value)));
    endfunction

    function int cube_solve();
      return amb_dpi_cube_solve(handle);
    endfunction

    function bit [CHANNELS-1:0] cube_word(int index);
      return CHANNELS'(amb_dpi_cube_word(handle, index));
    endfunction
  endclass

  // ==========================================================================
  // Random numbers
  // ==========================================================================

  // xorshift64* keeps every test reproducible from its seed alone
  class amb_rng;
    bit [63:0] state;

    function new(bit [63:0] seed);
      state = seed ^ 64'h9E37_79B9_7F4A_7C15;
      if (state == 0) state = 64'h1;
      void'(next());
    endfunction

    function bit [63:0] next();
      state ^= state >> 12;
      state ^= state << 25;
      state ^= state >> 27;
      return state * 64'h2545_F491_4F6C_DD1D;
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit == 0) return 0;
      return int'(next() % 64'(limit));
    endfunction

    function int unsigned range(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction

    function chain_vec_t chain_bits(int unsigned percent);
      chain_vec_t value = '0;
      for (int unsigned c = 0; c < CHAINS; c++) value[c] = chance(percent);
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Session configuration
  // ==========================================================================

  typedef enum int {
    STUCK_AT          = 0,
    LAUNCH_ON_CAPTURE = 1,
    LAUNCH_ON_SHIFT   = 2
  } capture_mode_e;

  localparam int unsigned CAPTURE_MODES = 3;

  function automatic string capture_mode_name(capture_mode_e mode);
    case (mode)
      LAUNCH_ON_CAPTURE: return "LOC";
      LAUNCH_ON_SHIFT:   return "LOS";
      default:           return "SA";
    endcase
  endfunction

  class amb_session_cfg;

    // MODE
    bit                topup;
    bit                plain;
    bit [1:0]          divider;
    bit                double_pulse;
    bit                stagger;
    bit                launch_on_shift;
    bit                static_mask_enable;
    bit                pattern_mask_enable;
    bit                dump_enable;
    bit                stream_from_store;
    bit                sig_unload;
    bit [7:0]          group_enable;

    // Pattern loop
    int unsigned       length;
    int unsigned       settle;
    int unsigned       dead;
    int unsigned       gap;
    int unsigned       k[MAX_GROUPS];
    int unsigned       hold;
    int unsigned       stride;
    int unsigned       interval_length;
    int unsigned       intervals;
    int unsigned       reseed_period;
    int unsigned       seed_count;
    int unsigned       channels;
    int unsigned       pwr_units;

    // Waits
    int unsigned       pwr_timeout;
    int unsigned       quiesce_timeout;
    int unsigned       reset_timeout;
    int unsigned       watchdog;

    // Store layout
    int unsigned       seed_base;
    int unsigned       gold_base;
    int unsigned       dump_base;
    int unsigned       smask_base;
    int unsigned       pmask_base;
    int unsigned       pmask_count;
    int unsigned       stream_base;
    int unsigned       stream_words;
    bit [127:0]        poly;

    // Bisection run
    int unsigned       bisect_interval;
    int unsigned       bisect_base;

    // Test-point phase table
    int unsigned       tp_phases;
    int unsigned       tp_start[MAX_PHASES];
    bit [63:0]         tp_ctrl[MAX_PHASES];
    bit [63:0]         tp_obs[MAX_PHASES];

    // Store contents
    seed_t             seeds[$];
    chain_vec_t        static_mask;
    int unsigned       pmask_pattern[$];
    chain_vec_t        pmask_value[$];

    function new();
      set_defaults();
    endfunction

    // Reset values of the programming registers
    function void set_defaults();
      topup               = 0;
      plain               = 0;
      divider             = 0;
      double_pulse        = 0;
      stagger             = 0;
      launch_on_shift     = 0;
      static_mask_enable  = 0;
      pattern_mask_enable = 0;
      dump_enable         = 0;
      stream_from_store   = 0;
      sig_unload          = 0;
      group_enable        = 8'((1 << GROUPS) - 1);
      length              = 16;
      settle              = 2;
      dead                = 1;
      gap                 = 1;
      foreach (k[g]) k[g] = 1;
      hold                = 0;
      stride              = 1;
      interval_length     = 1;
      intervals           = 1;
      reseed_period       = 0;
      seed_count          = 1;
      channels            = 1;
      pwr_units           = 1;
      pwr_timeout         = 16'h0100;
      quiesce_timeout     = 16'h0100;
      reset_timeout       = 16'h0100;
      watchdog            = 0;
      seed_base           = 0;
      gold_base           = 0;
      dump_base           = 0;
      smask_base          = 0;
      pmask_base          = 0;
      pmask_count         = 0;
      stream_base         = 0;
      stream_words        = 0;
      poly                = 128'(default_poly(PRPG_W));
      bisect_interval     = 0;
      bisect_base         = 0;
      tp_phases           = 1;
      foreach (tp_start[j]) tp_start[j] = 0;
      foreach (tp_ctrl[j]) tp_ctrl[j] = '0;
      foreach (tp_obs[j]) tp_obs[j] = '0;
      seeds.delete();
      static_mask         = '0;
      pmask_pattern.delete();
      pmask_value.delete();
    endfunction

    function amb_session_cfg copy();
      amb_session_cfg other = new();
      other.topup               = topup;
      other.plain               = plain;
      other.divider             = divider;
      other.double_pulse        = double_pulse;
      other.stagger             = stagger;
      other.launch_on_shift     = launch_on_shift;
      other.static_mask_enable  = static_mask_enable;
      other.pattern_mask_enable = pattern_mask_enable;
      other.dump_enable         = dump_enable;
      other.stream_from_store   = stream_from_store;
      other.sig_unload          = sig_unload;
      other.group_enable        = group_enable;
      other.length              = length;
      other.settle              = settle;
      other.dead                = dead;
      other.gap                 = gap;
      other.k                   = k;
      other.hold                = hold;
      other.stride              = stride;
      other.interval_length     = interval_length;
      other.intervals           = intervals;
      other.reseed_period       = reseed_period;
      other.seed_count          = seed_count;
      other.channels            = channels;
      other.pwr_units           = pwr_units;
      other.pwr_timeout         = pwr_timeout;
      other.quiesce_timeout     = quiesce_timeout;
      other.reset_timeout       = reset_timeout;
      other.watchdog            = watchdog;
      other.seed_base           = seed_base;
      other.gold_base           = gold_base;
      other.dump_base           = dump_base;
      other.smask_base          = smask_base;
      other.pmask_base          = pmask_base;
      other.pmask_count         = pmask_count;
      other.stream_base         = stream_base;
      other.stream_words        = stream_words;
      other.poly                = poly;
      other.bisect_interval     = bisect_interval;
      other.bisect_base         = bisect_base;
      other.tp_phases           = tp_phases;
      other.tp_start            = tp_start;
      other.tp_ctrl             = tp_ctrl;
      other.tp_obs              = tp_obs;
      other.seeds               = seeds;
      other.static_mask         = static_mask;
      other.pmask_pattern       = pmask_pattern;
      other.pmask_value         = pmask_value;
      return other;
    endfunction

    // ------------------------------------------------------------------------
    // Derived values
    // ------------------------------------------------------------------------

    function int unsigned patterns();
      return interval_length * intervals;
    endfunction

    // Phase of pattern p by the programmed table, phase 0 in a top-up session
    function int unsigned tp_phase_of(int unsigned pattern);
      int unsigned phase = 0;
      if (topup) return 0;
      for (int unsigned j = 1; j < tp_phases && j < MAX_PHASES; j++) begin
        if (pattern >= tp_start[j]) phase = j;
      end
      return phase;
    endfunction

    function int unsigned shift_period();
      return 1 << divider;
    endfunction

    function capture_mode_e capture_mode();
      if (launch_on_shift) return LAUNCH_ON_SHIFT;
      if (double_pulse) return LAUNCH_ON_CAPTURE;
      return STUCK_AT;
    endfunction

    function int unsigned pulses();
      return capture_mode() == LAUNCH_ON_CAPTURE ? 2 : 1;
    endfunction

    function int unsigned enabled_groups();
      int unsigned count = 0;
      for (int unsigned g = 0; g < GROUPS; g++) count += group_enable[g];
      return count;
    endfunction

    function int unsigned span();
      int unsigned groups = enabled_groups();
      if (!stagger || launch_on_shift) return pulses();
      return groups * pulses() + (groups - 1) * gap;
    endfunction

    // Cycles of a capture window at se, from the fall of se to the first
    // cycle of the boundary overhead
    function int unsigned window();
      if (launch_on_shift) return 1 + dead + settle;
      return 2 * settle + dead + span();
    endfunction

    function bit split_loads();
      return !topup && hold > 0;
    endfunction

    // Cycles of a load that the overhead leaves out besides the window. A
    // launch-on-shift load skips the rest of its last tick slot.
    function int unsigned scan_cycles(bit split);
      int unsigned ticks = (split ? 2 : 1) * length;
      if (launch_on_shift) return (ticks - 1) * shift_period() + 1;
      return ticks * shift_period();
    endfunction

    // Cycles from the last tick of a load to the fall of se
    function int unsigned fall_delay(bit final_unload);
      return launch_on_shift && !final_unload ? 1 : shift_period();
    endfunction

    // Ticks at the end of a load that are issued while scan_en_o is already
    // low and se still high, and so are never held back
    function int unsigned committed_ticks(bit final_unload);
      if (launch_on_shift && !final_unload) return SE_PIPE == 0 ? 0 : (SE_PIPE - 1) / shift_period() + 1;
      return SE_PIPE / shift_period();
    endfunction

    // Launch-on-shift needs simultaneous groups and a SETTLE that the
    // pipeline covers, so those fields are adjusted with the mode. At
    // SE_PIPE 0 the session stays invalid.
    function void set_capture_mode(capture_mode_e mode);
      double_pulse    = mode == LAUNCH_ON_CAPTURE;
      launch_on_shift = mode == LAUNCH_ON_SHIFT;
      if (mode == LAUNCH_ON_SHIFT) begin
        stagger = 0;
        if (SE_PIPE >= 1 && settle > SE_PIPE) settle = SE_PIPE;
      end
    endfunction

    // First failing capture-mode check (codes 18 to 21), -1 when all pass.
    // The reference model decodes neither LAUNCH_ON_SHIFT nor SE_PIPE.
    function int capture_check();
      if (double_pulse && launch_on_shift) return CHECK_CAPTURE_MODE;
      if (!launch_on_shift) return -1;
      if (SE_PIPE < 1) return CHECK_LOS_PIPE;
      if (settle > SE_PIPE) return CHECK_LOS_SETTLE;
      if (stagger) return CHECK_LOS_STAGGER;
      return -1;
    endfunction

    // Top-up words by the loads rule: WARMUP = ceil(V/C), none before the final unload
    function int unsigned warmup();
      if (!topup || channels == 0) return 0;
      return (TOPUP_VISIBLE + channels - 1) / channels;
    endfunction

    function int unsigned topup_words();
      return patterns() * (warmup() + length) + length;
    endfunction

    function int unsigned words_per_store_word();
      return channels == 0 ? 0 : 64 / channels;
    endfunction

    // ------------------------------------------------------------------------
    // Register images
    // ------------------------------------------------------------------------

    function bit [31:0] mode_word();
      bit [31:0] value = '0;
      value[0]     = topup;
      value[1]     = plain;
      value[3:2]   = divider;
      value[4]     = double_pulse;
      value[5]     = stagger;
      value[6]     = launch_on_shift;
      value[8]     = static_mask_enable;
      value[9]     = pattern_mask_enable;
      value[10]    = dump_enable;
      value[11]    = stream_from_store;
      value[12]    = sig_unload;
      value[23:16] = group_enable;
      return value;
    endfunction

    function bit [31:0] capture_word();
      return {20'd0, 4'(gap), 4'(dead), 4'(settle)};
    endfunction

    function bit [31:0] shape_word();
      bit [31:0] value = '0;
      for (int unsigned g = 0; g < MAX_GROUPS; g++) value[3*g+:3] = 3'(k[g]);
      return value;
    endfunction

    function bit [31:0] hold_word();
      return {5'd0, 11'(stride), 5'd0, 11'(hold)};
    endfunction

    function bit [31:0] patterns_word();
      return {7'd0, 9'(intervals), 16'(interval_length)};
    endfunction

    function bit [31:0] reseed_word();
      return {7'd0, 9'(seed_count), 16'(reseed_period)};
    endfunction

    // ------------------------------------------------------------------------
    // Store regions
    // ------------------------------------------------------------------------

    function int unsigned pmask_entry_index(int unsigned pattern);
      foreach (pmask_pattern[i]) if (pmask_pattern[i] == pattern) return i;
      return -1;
    endfunction

    // Lays the regions out back to back from word 0, returns 0 when they do not fit
    function bit place_regions();
      int unsigned next = 0;
      seed_base = next;
      next += seed_count * SW;
      gold_base = next;
      next += intervals * MW;
      dump_base = next;
      next += intervals * MW;
      smask_base = next;
      next += CW;
      pmask_base = next;
      pmask_count = pmask_pattern.size();
      next += pmask_count * (CW + 1);
      stream_base = next;
      return next <= STORE_WORDS;
    endfunction

    // Bisection table after the mask list, returns 0 when it does not fit
    function bit place_bisect_table();
      bisect_base = pmask_base + pmask_count * (CW + 1);
      return bisect_base + interval_length * MW <= STORE_WORDS;
    endfunction

    function bit [31:0] bisect_word();
      return 32'(bisect_interval);
    endfunction

    function void fill_seeds(amb_rng rng);
      seeds.delete();
      for (int unsigned j = 0; j < seed_count; j++) begin
        seed_t seed;
        for (int unsigned b = 0; b < PRPG_W; b += 64) begin
          word_t word = rng.next();
          for (int unsigned i = 0; i < 64; i++) if (b + i < PRPG_W) seed[b+i] = word[i];
        end
        if (seed == '0) seed[0] = 1'b1;
        seeds.push_back(seed);
      end
    endfunction

    // ------------------------------------------------------------------------
    // Random session
    // ------------------------------------------------------------------------

    // x_chains must stay masked; max_patterns bounds the run time
    function void randomize_session(amb_rng rng, chain_vec_t x_chains, int unsigned min_length,
                                    int unsigned max_patterns);
      int unsigned total;
      set_defaults();
      length = rng.range(min_length, min_length + 8);
      if (rng.chance(15)) length = rng.range(16, min_length);
      if (length > MAX_LEN) length = MAX_LEN;
      if (length < 16) length = 16;
      divider = 2'(rng.chance(70) ? rng.below(2) : rng.range(2, 3));
      plain = rng.chance(20);
      foreach (k[g]) k[g] = rng.below(5);
      case (rng.below(4))
        0: hold = 0;
        1: hold = CHAINS / 2;
        default: hold = rng.range(0, CHAINS / 2);
      endcase
      stride = rng.range(1, CHAINS - 1);
      intervals = rng.range(1, INTERVALS < 6 ? INTERVALS : 6);
      interval_length = rng.range(1, 6);
      total = patterns();
      if (total > max_patterns) interval_length = (max_patterns + intervals - 1) / intervals;
      seed_count = rng.range(1, SEEDS < 6 ? SEEDS : 6);
      reseed_period = rng.chance(30) ? 0 : rng.range(1, patterns() + 1);
      settle = rng.range(1, 15);
      dead = rng.below(16);
      gap = rng.below(16);
      double_pulse = rng.chance(50);
      stagger = rng.chance(50);
      do begin
        group_enable = '0;
        for (int unsigned g = 0; g < GROUPS; g++) group_enable[g] = rng.chance(70);
      end while (group_enable == 0);
      dump_enable = rng.chance(85);
      static_mask_enable = 1;
      static_mask = x_chains | (rng.chance(40) ? rng.chain_bits(5) : '0);
      pattern_mask_enable = rng.chance(40);
      if (pattern_mask_enable) begin
        for (int unsigned p = 0; p < patterns(); p++) begin
          if (rng.chance(40)) begin
            pmask_pattern.push_back(p);
            pmask_value.push_back(rng.chain_bits(rng.range(1, 30)));
          end
        end
      end
      fill_seeds(rng);
      while (!place_regions()) begin
        void'(pmask_pattern.pop_back());
        void'(pmask_value.pop_back());
      end

      // Top-up sessions and signature unload
      sig_unload = rng.chance(30);
      if (rng.chance(30)) begin
        topup             = 1;
        channels          = rng.range(1, CHANNEL_LIMIT);
        stream_from_store = rng.chance(40);
        if (stream_from_store) begin
          int unsigned needed = (topup_words() + words_per_store_word() - 1) / words_per_store_word();
          stream_words = STORE_WORDS - stream_base;
          if (needed < stream_words) stream_words = needed;
          if (rng.chance(30)) stream_words = rng.range(1, stream_words);
          if (stream_words == 0) stream_from_store = 0;
        end
      end

      // Launch-on-shift only where the build has a pipeline, drawn last so
      // that builds without one keep their earlier sessions
      if (SE_PIPE >= 1 && rng.chance(35)) begin
        settle = rng.range(1, SE_PIPE);
        set_capture_mode(LAUNCH_ON_SHIFT);
      end

      // Test-point phase table, drawn after everything else for the same reason
      if (rng.chance(50)) randomize_tp_table(rng);
    endfunction

    // Ascending starts below P from pattern 0, masks of the build's widths
    function void randomize_tp_table(amb_rng rng);
      int unsigned most = PHASES < patterns() ? PHASES : patterns();
      tp_phases = rng.range(1, most);
      tp_start[0] = 0;
      for (int unsigned j = 1; j < tp_phases; j++) begin
        tp_start[j] = rng.range(tp_start[j-1] + 1, patterns() - (tp_phases - j));
      end
      for (int unsigned j = 0; j < tp_phases; j++) begin
        tp_ctrl[j] = rng.next() & (TP_CTRL == 64 ? '1 : (64'd1 << TP_CTRL) - 1);
        tp_obs[j]  = rng.next() & (TP_OBS == 64 ? '1 : (64'd1 << TP_OBS) - 1);
      end
    endfunction

    function string describe();
      string text;
      text = $sformatf("L=%0d d=%0d I=%0d N=%0d P=%0d hold=%0d stride=%0d R=%0d seeds=%0d",
                       length, shift_period(), interval_length, intervals, patterns(), hold,
                       stride, reseed_period, seed_count);
      text = {text, $sformatf(" plain=%0d k=", plain)};
      for (int unsigned g = 0; g < GROUPS; g++) text = {text, $sformatf("%0d", k[g])};
      text = {text, $sformatf(" S=%0d D=%0d G=%0d dp=%0d los=%0d stag=%0d groups=%02h smask=%0d pmask=%0d/%0d",
                              settle, dead, gap, double_pulse, launch_on_shift, stagger, group_enable,
                              static_mask_enable, pattern_mask_enable, pmask_count)};
      text = {text, $sformatf(" dump=%0d sig_unload=%0d", dump_enable, sig_unload)};
      if (tp_phases > 1 || tp_ctrl[0] != 0 || tp_obs[0] != 0) begin
        text = {text, $sformatf(" tp=%0d", tp_phases)};
        for (int unsigned j = 0; j < tp_phases && j < MAX_PHASES; j++) begin
          text = {text, $sformatf(" %0d:%0h/%0h", tp_start[j], tp_ctrl[j][TP_CTRL-1:0],
                                  tp_obs[j][TP_OBS-1:0])};
        end
      end
      if (topup) begin
        text = {text, $sformatf(" topup C=%0d W=%0d %s", channels, warmup(),
                                stream_from_store ? $sformatf("store %0d words", stream_words) :
                                                    "pins")};
      end
      return text;
    endfunction
  endclass

  // ==========================================================================
  // APB master
  // ==========================================================================

  typedef struct {
    bit        done;
    bit        slverr;
    bit [31:0] rdata;
    int        waits;
    longint    last_cycle;
  } apb_result_t;

  class amb_apb_master;
    virtual amb_apb_if vif;
    amb_rng            rng;
    int unsigned       idle_max;
    bit                check_waits = 1;
    longint            last_cycle;

    // Every accepted programming or store write is copied into these models
    amb_model          mirrors[$];

    function new(virtual amb_apb_if vif, amb_rng rng);
      this.vif      = vif;
      this.rng      = rng;
      this.idle_max = 0;
    endfunction

    task automatic idle();
      vif.psel    <= 1'b0;
      vif.penable <= 1'b0;
      vif.pwrite  <= 1'b0;
      vif.paddr   <= '0;
      vif.pwdata  <= '0;
      vif.pstrb   <= '0;
      vif.pprot   <= '0;
    endtask

    // One transfer driven on falling edges; pready is sampled in the same half cycle
    task automatic access(input bit write, input bit [15:0] address, input bit [31:0] wdata,
                          input bit [3:0] strobe, output apb_result_t result);
      int unsigned gap = rng.below(idle_max + 1);
      result = '{done: 0, slverr: 0, rdata: 0, waits: 0, last_cycle: 0};
      repeat (gap) @(negedge vif.clk);
      @(negedge vif.clk);
      vif.psel    <= 1'b1;
      vif.penable <= 1'b0;
      vif.pwrite  <= write;
      vif.paddr   <= address;
      vif.pwdata  <= write ? wdata : 32'(rng.next());
      vif.pstrb   <= write ? strobe : 4'b0000;
      vif.pprot   <= 3'(rng.next());
      @(negedge vif.clk);
      vif.penable <= 1'b1;
      forever begin
        if (!vif.rst_n) break;
        #1;
        if (vif.pready) begin
          result.done       = 1;
          result.slverr     = vif.pslverr;
          result.rdata      = vif.prdata;
          result.last_cycle = vif.cycle;
          break;
        end
        result.waits++;
        @(negedge vif.clk);
      end
      if (result.done) last_cycle = result.last_cycle;
      if (result.done && write && !result.slverr) mirror(address, wdata);
      @(negedge vif.clk);
      idle();
      if (result.done && check_waits) begin
        if (address < 16'h8000 && result.waits != 1) begin
          tb_error($sformatf("register access at %04h took %0d wait states, expected 1",
                             address, result.waits));
        end
        if (address >= 16'h8000 && (result.waits < 1 || result.waits > 7)) begin
          tb_error($sformatf("store access at %04h took %0d wait states, expected 1 to 7",
                             address, result.waits));
        end
      end
    endtask

    function void mirror(bit [15:0] address, bit [31:0] data);
      foreach (mirrors[m]) begin
        if (address >= STORE_WINDOW) begin
          amb_dpi_store_write_lane(mirrors[m].handle, (address - STORE_WINDOW) / 8, address[2], data);
        end else begin
          mirrors[m].reg_write({address[15:2], 2'b00}, data);
        end
      end
    endfunction

    task automatic write(input bit [15:0] address, input bit [31:0] data, output bit slverr);
      apb_result_t result;
      access(1'b1, address, data, 4'b1111, result);
      slverr = result.slverr;
    endtask

    task automatic read(input bit [15:0] address, output bit [31:0] data, output bit slverr);
      apb_result_t result;
      access(1'b0, address, '0, 4'b0000, result);
      data   = result.rdata;
      slverr = result.slverr;
    endtask

    task automatic write_ok(input bit [15:0] address, input bit [31:0] data);
      bit slverr;
      write(address, data, slverr);
      if (slverr) tb_error($sformatf("write %08h to %04h ended with PSLVERR", data, address));
    endtask

    task automatic read_ok(input bit [15:0] address, output bit [31:0] data);
      bit slverr;
      read(address, data, slverr);
      if (slverr) tb_error($sformatf("read of %04h ended with PSLVERR", address));
    endtask

    task automatic write_err(input bit [15:0] address, input bit [31:0] data);
      bit slverr;
      write(address, data, slverr);
      if (!slverr) tb_error($sformatf("write %08h to %04h completed, PSLVERR expected", data, address));
    endtask

    task automatic store_write(input int unsigned word, input word_t data);
      write_ok(16'(STORE_WINDOW + 8 * word), data[31:0]);
      write_ok(16'(STORE_WINDOW + 8 * word + 4), data[63:32]);
    endtask

    task automatic store_read(input int unsigned word, output word_t data);
      bit [31:0] low;
      bit [31:0] high;
      read_ok(16'(STORE_WINDOW + 8 * word), low);
      read_ok(16'(STORE_WINDOW + 8 * word + 4), high);
      data = {high, low};
    endtask
  endclass

  // ==========================================================================
  // Store image and register programming
  // ==========================================================================

  class amb_store_image;
    word_t words[STORE_WORDS];

    function void put_seed(int unsigned base, int unsigned index, seed_t seed);
      for (int unsigned w = 0; w < SW; w++) begin
        word_t word = '0;
        for (int unsigned i = 0; i < 64; i++) if (64 * w + i < PRPG_W) word[i] = seed[64*w+i];
        if (base + index * SW + w < STORE_WORDS) words[base+index*SW+w] = word;
      end
    endfunction

    function void put_sig(int unsigned base, int unsigned index, sig_t sig);
      for (int unsigned w = 0; w < MW; w++) begin
        word_t word = '0;
        for (int unsigned i = 0; i < 64; i++) if (64 * w + i < MISR_W) word[i] = sig[64*w+i];
        if (base + index * MW + w < STORE_WORDS) words[base+index*MW+w] = word;
      end
    endfunction

    function sig_t get_sig(int unsigned base, int unsigned index);
      sig_t sig;
      for (int unsigned b = 0; b < MISR_W; b++) sig[b] = words[base+index*MW+b/64][b%64];
      return sig;
    endfunction

    function void put_mask(int unsigned base, chain_vec_t mask);
      for (int unsigned w = 0; w < CW; w++) begin
        word_t word = '0;
        for (int unsigned i = 0; i < 64; i++) if (64 * w + i < CHAINS) word[i] = mask[64*w+i];
        if (base + w < STORE_WORDS) words[base+w] = word;
      end
    endfunction

    // Seeds, static mask and mask list of one session
    function void put_session(amb_session_cfg cfg);
      foreach (cfg.seeds[j]) put_seed(cfg.seed_base, j, cfg.seeds[j]);
      put_mask(cfg.smask_base, cfg.static_mask);
      foreach (cfg.pmask_pattern[i]) begin
        if (cfg.pmask_base + i * (CW + 1) < STORE_WORDS) begin
          words[cfg.pmask_base+i*(CW+1)] = word_t'(cfg.pmask_pattern[i]);
        end
        put_mask(cfg.pmask_base + i * (CW + 1) + 1, cfg.pmask_value[i]);
      end
    endfunction
  endclass

  // Writes the programming registers of one session
  task automatic program_registers(amb_apb_master apb, amb_session_cfg cfg);
    apb.write_ok(REG_MODE, cfg.mode_word());
    apb.write_ok(REG_LENGTH, 32'(cfg.length));
    apb.write_ok(REG_CAPTURE, cfg.capture_word());
    apb.write_ok(REG_SHAPE, cfg.shape_word());
    apb.write_ok(REG_HOLD, cfg.hold_word());
    apb.write_ok(REG_PATTERNS, cfg.patterns_word());
    apb.write_ok(REG_RESEED, cfg.reseed_word());
    apb.write_ok(REG_TOPUP, 32'(cfg.channels));
    apb.write_ok(REG_TIMEOUT0, {16'(cfg.quiesce_timeout), 16'(cfg.pwr_timeout)});
    apb.write_ok(REG_TIMEOUT1, 32'(cfg.reset_timeout));
    apb.write_ok(REG_WATCHDOG, cfg.watchdog);
    apb.write_ok(REG_SEED_BASE, 32'(cfg.seed_base));
    apb.write_ok(REG_GOLD_BASE, 32'(cfg.gold_base));
    apb.write_ok(REG_DUMP_BASE, 32'(cfg.dump_base));
    apb.write_ok(REG_SMASK_BASE, 32'(cfg.smask_base));
    apb.write_ok(REG_PMASK_BASE, 32'(cfg.pmask_base));
    apb.write_ok(REG_PMASK_COUNT, 32'(cfg.pmask_count));
    apb.write_ok(REG_STREAM_BASE, 32'(cfg.stream_base));
    apb.write_ok(REG_STREAM_WORDS, 32'(cfg.stream_words));
    for (int unsigned n = 0; n < 4; n++) apb.write_ok(16'(REG_POLY0 + 4 * n), cfg.poly[32*n+:32]);
    program_tp_registers(apb, cfg);

    // Left alone at its reset value, as the phase table is
    if (apb.mirrors.size() == 0 || amb_dpi_reg_read(apb.mirrors[0].handle, REG_POWER) != cfg.pwr_units) begin
      apb.write_ok(REG_POWER, 32'(cfg.pwr_units));
    end
  endtask

  // Phase table of the build's phases (the others are unmapped). A register
  // is written only where it differs from the first mirror, so that sessions
  // with the reset table leave the phase table untouched.
  task automatic program_tp_registers(amb_apb_master apb, amb_session_cfg cfg);
    bit [15:0] address[$];
    bit [31:0] value[$];
    address.push_back(REG_TP_PHASES);
    value.push_back(32'(cfg.tp_phases));
    for (int unsigned j = 0; j < PHASES; j++) begin
      address.push_back(16'(REG_TP_START0 + 4 * j));
      value.push_back(32'(cfg.tp_start[j]));
      for (int unsigned w = 0; w < 2; w++) begin
        address.push_back(16'(REG_TP_CTRL0 + 8 * j + 4 * w));
        value.push_back(cfg.tp_ctrl[j][32*w+:32]);
        address.push_back(16'(REG_TP_OBS0 + 8 * j + 4 * w));
        value.push_back(cfg.tp_obs[j][32*w+:32]);
      end
    end
    foreach (address[i]) begin
      if (apb.mirrors.size() == 0 || amb_dpi_reg_read(apb.mirrors[0].handle, address[i]) != value[i]) begin
        apb.write_ok(address[i], value[i]);
      end
    end
  endtask

endpackage
