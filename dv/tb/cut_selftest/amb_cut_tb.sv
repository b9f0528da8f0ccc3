// ============================================================================
// amb_cut_tb.sv : self-test of the CUT model against its reference
// ============================================================================

module amb_cut_tb;
  import amb_cut_pkg::*;

  parameter int unsigned CHAINS = 256;
  parameter int unsigned GROUPS = 8;
  parameter int unsigned MAX_LEN = 512;
  parameter bit UNEVEN = 1'b0;
  parameter int unsigned PATTERNS = 48;
  parameter int unsigned SEED = 1;
  parameter int unsigned TP_CTRL = 16;
  parameter int unsigned TP_OBS = 16;

  // Quadratic spacing gives groups of different sizes
  function automatic amb_pkg::group_first_t group_first();
    amb_pkg::group_first_t first = amb_pkg::even_group_first(CHAINS, GROUPS);
    if (UNEVEN) begin
      for (int unsigned g = 1; g < GROUPS; g++) begin
        first[g] = amb_pkg::CHAIN_W'((g * g * CHAINS) / (GROUPS * GROUPS));
      end
    end
    return first;
  endfunction

  localparam int unsigned LANES = lanes_for(CHAINS, MAX_LEN);
  localparam int unsigned FLOPS = flop_count(LANES);
  localparam int unsigned FUNCTIONAL = functional_count(LANES);
  localparam int unsigned LONGEST = max_chain_length(CHAINS, LANES);
  localparam int unsigned CELLS = FLOPS + TP_OBS;
  localparam amb_pkg::group_first_t GROUP_FIRST = group_first();
  localparam int unsigned MAX_REPORTS = 10;
  localparam logic [FLOPS-1:0] FUNCTIONAL_MASK = {{X_FLOPS{1'b0}}, {FUNCTIONAL{1'b1}}};

  typedef logic [FLOPS-1:0] flops_t;
  typedef logic [CHAINS-1:0] chains_t;
  typedef logic [GROUPS-1:0] groups_t;
  typedef logic [TP_CTRL-1:0] ctrl_t;
  typedef logic [TP_OBS-1:0] observe_t;
  typedef amb_cut_ref#(CHAINS, GROUPS, LANES, TP_OBS) cut_ref_t;

  // One clock cycle of CUT inputs
  typedef struct {
    logic     scan_en;
    chains_t  shift_en;
    groups_t  capture_en;
    chains_t  scan_in;
    ctrl_t    ctrl_en;
    observe_t obs_en;
  } request_t;

  // ==========================================================================
  // CUT
  // ==========================================================================

  logic    clk;
  logic    scan_en;
  chains_t scan_in;
  chains_t scan_out;
  chains_t chain_shift_en;
  groups_t capture_en;
  chains_t x_out;
  flops_t   state;
  flops_t   x_flag;
  ctrl_t    tp_ctrl_en;
  observe_t tp_obs_en;
  observe_t obs_state;
  observe_t obs_x_flag;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  amb_cut #(
      .CHAINS           (CHAINS),
      .GROUPS           (GROUPS),
      .GROUP_FIRST_CHAIN(GROUP_FIRST),
      .LANES            (LANES),
      .SEED             (SEED),
      .TP_CTRL          (TP_CTRL),
      .TP_OBS           (TP_OBS)
  ) u_cut (
      .clk_i           (clk),
      .scan_en_i       (scan_en),
      .scan_in_i       (scan_in),
      .scan_out_o      (scan_out),
      .chain_shift_en_i(chain_shift_en),
      .capture_en_i    (capture_en),
      .tp_ctrl_en_i    (tp_ctrl_en),
      .tp_obs_en_i     (tp_obs_en),
      .x_out_o         (x_out),
      .state_o         (state),
      .x_flag_o        (x_flag),
      .obs_state_o     (obs_state),
      .obs_x_flag_o    (obs_x_flag)
  );

  // ==========================================================================
  // Helpers
  // ==========================================================================

  cut_ref_t        cut_ref;
  chain_mask_t     x_chains;
  request_t        requests           [$];

  int unsigned     pending = 0;
  int unsigned     ctrl_percent = 0;
  int unsigned     obs_percent = 0;
  int unsigned     errors = 0;
  longint unsigned checked_bits = 0;
  longint unsigned unload_bits = 0;
  ram_word_t       x_digest = '0;
  bit              x_contained = 1'b0;

  function automatic void fail(string message);
    errors++;
    if (errors <= MAX_REPORTS) $display("amb_cut_tb: ERROR %s at %0t", message, $time);
  endfunction

  function automatic flops_t random_flops();
    flops_t value;
    for (int unsigned f = 0; f < FLOPS; f++) value[f] = 1'($urandom_range(1));
    return value;
  endfunction

  function automatic chains_t random_chains(int unsigned percent);
    chains_t value;
    for (int unsigned c = 0; c < CHAINS; c++) value[c] = ($urandom_range(99) < percent);
    return value;
  endfunction

  function automatic ctrl_t random_ctrl(int unsigned percent);
    ctrl_t value;
    for (int unsigned j = 0; j < TP_CTRL; j++) value[j] = ($urandom_range(99) < percent);
    return value;
  endfunction

  function automatic observe_t random_observe(int unsigned percent);
    observe_t value;
    for (int unsigned j = 0; j < TP_OBS; j++) value[j] = ($urandom_range(99) < percent);
    return value;
  endfunction

  // Kept out of line, so that the logic is compiled once
  function automatic flops_t next_of(flops_t value, ram_word_t ram_data, ctrl_t ctrl_en = '0);
    /*verilator no_inline_task*/
    return u_cut.u_logic.next_state(value, ram_data, ctrl_en);
  endfunction

  function automatic logic site_of(flops_t value, ctrl_t ctrl_en, int unsigned site);
    /*verilator no_inline_task*/
    logic [255:0] nodes = 256'(u_cut.u_logic.site_values(value, ctrl_en));
    return (site < 256) ? nodes[8'(site)] : 1'b0;
  endfunction

  function automatic observe_t observe_of(flops_t value, ctrl_t ctrl_en);
    /*verilator no_inline_task*/
    return u_cut.u_logic.observe_nodes(value, ctrl_en);
  endfunction

  function automatic int unsigned last_cell(cut_ref_t model, int unsigned chain);
    return model.cells[model.first[chain+1]-1];
  endfunction

  // ==========================================================================
  // Driver and comparison
  // ==========================================================================

  // Mismatches between model and reference after an edge
  function automatic int unsigned compare(cut_ref_t model, bit contained, bit verbose);
    flops_t      value_diff = (state ^ model.value) & ~model.x_flag;
    flops_t      flag_diff = x_flag ^ model.x_flag;
    observe_t    obs_diff = (obs_state ^ model.obs_value) & ~model.obs_x_flag;
    int unsigned count = 0;
    int unsigned last;

    if (obs_diff != '0 || obs_x_flag != model.obs_x_flag) begin
      count++;
      if (verbose) $display("amb_cut_tb: ERROR observe cells differ");
    end
    if (flag_diff != '0) begin
      count++;
      if (verbose) $display("amb_cut_tb: ERROR %0d X flags differ", $countones(flag_diff));
    end
    if (value_diff != '0) begin
      count++;
      if (verbose) $display("amb_cut_tb: ERROR %0d known flops differ", $countones(value_diff));
    end
    for (int unsigned c = 0; c < CHAINS; c++) begin
      last = last_cell(model, c);
      if (x_out[c] != model.x_of(last) || (!x_out[c] && scan_out[c] != model.value_of(last))) begin
        count++;
        if (verbose) $display("amb_cut_tb: ERROR chain %0d scan output", c);
      end
      if (contained && x_out[c] && !x_chains[c]) begin
        count++;
        if (verbose) $display("amb_cut_tb: ERROR X leaves chain %0d", c);
      end
    end
    if (contained && x_flag[FUNCTIONAL-1:0] != '0) begin
      count++;
      if (verbose) $display("amb_cut_tb: ERROR X flag on a functional flop");
    end
    return count;
  endfunction

  // Mismatches in the bits that leave the shifting chains at this edge
  function automatic int unsigned unload_check(cut_ref_t model, request_t request, bit verbose,
                                               output int unsigned compared);
    int unsigned count = 0;
    int unsigned last;
    compared = 0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      last = last_cell(model, c);
      if ((request.shift_en[c] || request.capture_en[model.group[c]]) && !model.x_of(last)) begin
        compared++;
        if (scan_out[c] != model.value_of(last)) begin
          count++;
          if (verbose) $display("amb_cut_tb: ERROR chain %0d unload bit", c);
        end
      end
    end
    return count;
  endfunction

  // One request per cycle, applied at the falling edge. A single driver keeps
  // the generated C++ small, because every task call is inlined.
  initial begin : driver
    request_t    request;
    flops_t      expected_next;
    observe_t    expected_observe;
    int unsigned compared;

    forever begin
      wait (requests.size() != 0);
      request          = requests.pop_front();
      expected_next    = '0;
      expected_observe = '0;
      if (request.scan_en) begin
        errors += unload_check(cut_ref, request, errors < MAX_REPORTS, compared);
        unload_bits += longint'(compared);
      end else begin
        expected_next = next_of(cut_ref.value, '0, request.ctrl_en);
        expected_observe = observe_of(cut_ref.value, request.ctrl_en);
      end
      scan_en        = request.scan_en;
      chain_shift_en = request.shift_en;
      capture_en     = request.capture_en;
      scan_in        = request.scan_in;
      tp_ctrl_en     = request.ctrl_en;
      tp_obs_en      = request.obs_en;
      cut_ref.clock(request.scan_en, request.shift_en, request.capture_en, request.scan_in,
                    expected_next, request.obs_en, expected_observe);

      @(negedge clk);
      errors += compare(cut_ref, x_contained, errors < MAX_REPORTS);
      checked_bits += longint'(FLOPS) - longint'($countones(cut_ref.x_flag));
      pending--;
    end
  end

  // Test-point enables are drawn per cycle, so shift cycles show that they
  // do not act there
  function automatic void push(logic scan_en_value, chains_t shift_en_value, groups_t capture_value,
                               chains_t scan_in_value);
    requests.push_back('{scan_en_value, shift_en_value, capture_value, scan_in_value,
                       random_ctrl(ctrl_percent), random_observe(obs_percent)});
    pending++;
  endfunction

  // Returns at the falling edge after the last request
  task automatic flush();
    wait (pending == 0);
  endtask

  // ==========================================================================
  // Sequences
  // ==========================================================================

  task automatic idle(int unsigned cycles);
    repeat (cycles) push(1'($urandom_range(1)), '0, '0, random_chains(50));
    flush();
  endtask

  // Random load; per_cycle redraws the shifting chains on every tick
  task automatic load(int unsigned ticks, chains_t shift_en_value, bit per_cycle);
    repeat (ticks) begin
      push(1'b1, per_cycle ? random_chains(70) : shift_en_value, '0, random_chains(50));
    end
    flush();
  endtask

  task automatic capture(groups_t groups, bit double_pulse, chains_t shift_en_value);
    push(1'b0, shift_en_value, groups, '0);
    if (double_pulse) push(1'b0, shift_en_value, groups, '0);
    flush();
    for (int unsigned b = 0; b < X_FLOPS; b++) begin
      x_digest = {x_digest[30:0], x_digest[31]} ^ 32'(state[FUNCTIONAL+b]);
    end
  endtask

  // ==========================================================================
  // Stitching checks
  // ==========================================================================

  function automatic void check_stitching();
    real         average;
    int unsigned total;
    int unsigned covered;
    int unsigned needed;
    bit          seen    [ FLOPS];
    int unsigned length  [CHAINS];
    int unsigned sorted  [    ];
    int unsigned x_cells;
    int unsigned flop;
    bit          in_x;

    // Every flop exactly once, lengths within about 25% of the average
    average = real'(FLOPS) / real'(CHAINS);
    total   = 0;
    foreach (seen[f]) seen[f] = 1'b0;
    for (int unsigned c = 0; c < CHAINS; c++) begin
      length[c] = chain_length(CHAINS, LANES, c);
      total += length[c];
      if (length[c] < 1) fail($sformatf("chain %0d is empty", c));
      if (real'(length[c]) < 0.73 * average - 1.0 || real'(length[c]) > 1.27 * average + 1.0) begin
        fail($sformatf("chain %0d length %0d too far from %.1f", c, length[c], average));
      end
      for (int unsigned i = 0; i < length[c]; i++) begin
        flop = chain_cell_flop(CHAINS, LANES, c, i);
        if (flop >= FLOPS) fail($sformatf("chain %0d cell %0d has no flop", c, i));
        else if (seen[flop]) fail($sformatf("flop %0d stitched twice", flop));
        else seen[flop] = 1'b1;
      end
    end
    if (total != FLOPS) fail($sformatf("chains hold %0d cells, CUT has %0d flops", total, FLOPS));
    foreach (seen[f]) if (!seen[f]) fail($sformatf("flop %0d not stitched", f));
    if (average >= 4.0 && max_chain_length(CHAINS, LANES) == min_chain_length(CHAINS, LANES)) begin
      fail("chains are all of one length");
    end
    sorted = new[CHAINS];
    foreach (length[c]) sorted[c] = length[c];
    sorted.rsort();
    if (LONGEST != sorted[0]) fail("max_chain_length is not the longest chain");

    // X sources at the scan-out end of the fewest chains
    for (int unsigned c = 0; c < CHAINS; c++) begin
      x_cells = 0;
      in_x    = 1'b0;
      for (int unsigned i = 0; i < length[c]; i++) begin
        flop = chain_cell_flop(CHAINS, LANES, c, i);
        if (is_x_source(LANES, flop)) begin
          x_cells++;
          in_x = 1'b1;
        end else if (in_x) begin
          fail($sformatf("chain %0d has a functional cell after an X source", c));
        end
      end
      if ((x_cells != 0) != x_chains[c]) fail($sformatf("chain %0d X mask bit", c));
    end
    covered = 0;
    needed  = 0;
    foreach (sorted[i]) begin
      if (covered < X_FLOPS) begin
        covered += sorted[i];
        needed++;
      end
    end
    if (x_chain_count(CHAINS, LANES) != needed) begin
      fail($sformatf("%0d X chains where %0d suffice", x_chain_count(CHAINS, LANES), needed));
    end

    // Observe cells fill each chain up to the longest at most, never in an X
    // chain, and every cell appears exactly once
    begin
      bit          cell_seen[CELLS];
      int unsigned scan_len;
      foreach (cell_seen[f]) cell_seen[f] = 1'b0;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        scan_len = scan_length(CHAINS, LANES, TP_OBS, c);
        if (scan_len > LONGEST) fail($sformatf("chain %0d grows to %0d cells", c, scan_len));
        if (scan_len != length[c] && x_chains[c]) fail($sformatf("X chain %0d observes", c));
        for (int unsigned i = 0; i < scan_len; i++) begin
          flop = scan_cell_flop(CHAINS, LANES, TP_OBS, c, i);
          if (flop >= CELLS) fail($sformatf("chain %0d cell %0d has no cell", c, i));
          else if (cell_seen[flop]) fail($sformatf("cell %0d stitched twice", flop));
          else cell_seen[flop] = 1'b1;
          if ((i < length[c]) != (flop < FLOPS)) fail($sformatf("chain %0d cell %0d order", c, i));
        end
      end
      foreach (cell_seen[f]) if (!cell_seen[f]) fail($sformatf("cell %0d not stitched", f));
    end

    // Lane count for MAX_LEN
    if (lanes_fit(CHAINS, LANES, MAX_LEN)) begin
      if (LONGEST > MAX_LEN) fail("longest chain exceeds MAX_LEN");
      if (LANES < DEFAULT_LANES && lanes_fit(CHAINS, LANES + 1, MAX_LEN)) begin
        fail("lanes_for is not the largest fit");
      end
    end else if (LANES != 1) begin
      fail("lanes_for returned an unfit lane count");
    end
  endfunction

  // ==========================================================================
  // Next-state logic checks
  // ==========================================================================

  function automatic void check_logic();
    flops_t    value;
    flops_t    other;
    flops_t    next;
    flops_t    other_next;
    flops_t    ones = '0;
    flops_t    zeros = '0;
    flops_t    toggled;
    ram_word_t ram_data;
    bit        observed;

    // RAM flops feed nothing but the RAM stage
    repeat (32) begin
      value    = random_flops();
      other    = random_flops();
      ram_data = $urandom;
      other    = (other & ~FUNCTIONAL_MASK) | (value & FUNCTIONAL_MASK);
      next = next_of(value, ram_data);
      other_next = next_of(other, $urandom);
      if (((next ^ other_next) & FUNCTIONAL_MASK) != '0) fail("RAM flops reach the logic");
      for (int unsigned b = 0; b < RAM_W; b++) begin
        if (next[ram_data_flop(LANES, b)] != ram_data[b]) fail("RAM data register");
        if (next[ram_stage_flop(LANES, b)] != value[ram_data_flop(LANES, b)]) fail("RAM stage");
      end
      ones |= next;
      zeros |= ~next;
    end

    // Every functional next bit toggles
    toggled = ones & zeros & FUNCTIONAL_MASK;
    if (toggled != FUNCTIONAL_MASK) begin
      fail($sformatf("%0d next-state bits never toggle", FUNCTIONAL - $countones(toggled)));
    end

    // Every functional flop reaches a next-state bit
    for (int unsigned f = 0; f < FUNCTIONAL; f++) begin
      observed = 1'b0;
      for (int unsigned t = 0; t < 256 && !observed; t++) begin
        value = random_flops();
        other = value;
        other[f] = ~value[f];
        next = next_of(value, '0);
        other_next = next_of(other, '0);
        observed = ((next ^ other_next) & FUNCTIONAL_MASK) != '0;
      end
      if (!observed) fail($sformatf("flop %0d reaches no next-state bit", f));
    end

    // A control point forces its site while enabled and changes nothing where
    // the site already holds the forced value
    for (int unsigned j = 0; j < TP_CTRL; j++) begin
      int unsigned site = int'(u_cut.u_logic.CTRL_SITE[j]);
      logic        forced = u_cut.u_logic.CTRL_ONE[j];
      repeat (64) begin
        value = random_flops();
        if (site_of(value, ctrl_t'(1) << j, site) != forced) begin
          fail($sformatf("control point %0d does not force site %0d", j, site));
        end
        if (site_of(
                value, '0, site
            ) == forced && next_of(
                value, '0, ctrl_t'(1) << j
            ) != next_of(
                value, '0
            )) begin
          fail($sformatf("control point %0d acts beyond site %0d", j, site));
        end
      end
    end
  endfunction

  // ==========================================================================
  // Directed sequences
  // ==========================================================================

  function automatic void check_x_sources(bit stage_x);
    for (int unsigned b = 0; b < RAM_W; b++) begin
      if (!x_flag[ram_data_flop(LANES, b)]) fail("RAM data flop not X after capture");
      if (x_flag[ram_stage_flop(LANES, b)] != stage_x) fail("RAM stage X flag");
    end
  endfunction

  // Chains of other groups keep their state
  task automatic check_group_capture(int unsigned group);
    int unsigned flop_group[CELLS];
    flops_t      previous;
    groups_t     groups;

    for (int unsigned c = 0; c < CHAINS; c++) begin
      for (int unsigned p = cut_ref.first[c]; p < cut_ref.first[c+1]; p++) begin
        flop_group[cut_ref.cells[p]] = cut_ref.group[c];
      end
    end
    previous = state;
    groups = '0;
    groups[group] = 1'b1;
    capture(groups, 1'b0, '0);
    for (int unsigned f = 0; f < FLOPS; f++) begin
      if (flop_group[f] != group && state[f] != previous[f]) begin
        fail($sformatf("flop %0d outside group %0d changed", f, group));
      end
    end
  endtask

  task automatic run_directed();
    flops_t forced;
    flops_t forced_x;

    // Power-up state is unknown
    if (x_flag != '1) fail("power-up state not flagged unknown");
    if (x_out != '1) fail("power-up scan outputs not flagged unknown");

    // Full load, then a single pulse leaves the RAM stage known
    load(LONGEST, '1, 1'b0);
    if (x_flag != '0 || obs_x_flag != '0) fail("X flags left after a full load");
    x_contained = 1'b1;
    capture('1, 1'b0, '0);
    check_x_sources(1'b0);

    // A double pulse makes the RAM stage X as well
    load(LONGEST, '1, 1'b0);
    capture('1, 1'b1, '0);
    check_x_sources(1'b1);

    // One group at a time
    for (int unsigned g = 0; g < GROUPS; g++) begin
      load(LONGEST, '1, 1'b0);
      check_group_capture(g);
    end

    // Forced state
    load(LONGEST, '1, 1'b0);
    forced = random_flops();
    u_cut.force_state(forced, '0);
    cut_ref.set_state(forced, '0);
    #1;
    if (state != forced || x_flag != '0) fail("force_state");
    capture('1, 1'b0, '0);
    load(LONGEST, '1, 1'b0);

    // An X on a functional flop spreads to every captured functional flop
    x_contained = 1'b0;
    forced = random_flops();
    forced_x = '0;
    forced_x[$urandom_range(FUNCTIONAL-1)] = 1'b1;
    u_cut.force_state(forced, forced_x);
    cut_ref.set_state(forced, forced_x);
    capture(groups_t'(1), 1'b0, '0);
    if (x_flag[FUNCTIONAL-1:0] == forced_x[FUNCTIONAL-1:0]) fail("functional X did not spread");
    load(LONGEST, '1, 1'b0);
    if (x_flag != '0) fail("X flags left after reload");
    x_contained = 1'b1;
  endtask

  // ==========================================================================
  // Random patterns
  // ==========================================================================

  task automatic run_random();
    chains_t     shift_en_value;
    groups_t     groups;
    int unsigned ticks;

    for (int unsigned p = 0; p < PATTERNS; p++) begin
      ctrl_percent = (p % 6 < 3) ? 0 : 25 * (p % 6 - 2);
      obs_percent = (p % 5 < 2) ? 0 : 50 * (p % 5 - 2);
      shift_en_value = (p % 3 == 1) ? random_chains(80) : '1;
      ticks = (p % 7 == 6) ? $urandom_range(LONGEST, 1) : LONGEST;
      load(ticks, shift_en_value, p % 5 == 4);
      idle($urandom_range(2));

      case (p % 4)
        0:       groups = groups_t'(1) << $urandom_range(GROUPS - 1);
        1:       groups = '1;
        2:       groups = groups_t'($urandom);
        default: groups = '0;
      endcase
      capture(groups, 1'($urandom_range(1)), (p % 4 == 3) ? random_chains(30) : '0);
      idle($urandom_range(2));
    end

    // Final unload
    ctrl_percent = 0;
    obs_percent  = 0;
    load(LONGEST, '1, 1'b0);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================

  initial begin
    process::self().srandom(SEED);
    x_chains       = x_chain_mask(CHAINS, LANES);
    cut_ref        = new(GROUP_FIRST);
    scan_en        = 1'b1;
    chain_shift_en = '0;
    capture_en     = '0;
    scan_in        = '0;
    tp_ctrl_en     = '0;
    tp_obs_en      = '0;

    $display("amb_cut_tb: CHAINS %0d GROUPS %0d LANES %0d FLOPS %0d longest %0d X chains %0d",
             CHAINS, GROUPS, LANES, FLOPS, LONGEST, x_chain_count(CHAINS, LANES));
    $display("amb_cut_tb: %0d control points, %0d observe cells", TP_CTRL, TP_OBS);
    if (!lanes_fit(CHAINS, LANES, MAX_LEN)) begin
      $display("amb_cut_tb: the smallest CUT has chains longer than MAX_LEN %0d", MAX_LEN);
    end

    check_stitching();
    check_logic();
    @(negedge clk);
    run_directed();
    run_random();

    if (checked_bits == 0 || unload_bits == 0) fail("nothing was compared");
    $display("amb_cut_tb: %0d state bits and %0d unload bits compared", checked_bits, unload_bits);
    $display("amb_cut_tb: x digest %08h", x_digest);
    if (errors != 0) $fatal(1, "amb_cut_tb: FAIL with %0d errors", errors);
    $display("amb_cut_tb: PASS");
    $finish;
  end

endmodule
