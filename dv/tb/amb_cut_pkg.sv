// ============================================================================
// amb_cut_pkg.sv : CUT model stitching and reference capture
// ============================================================================

// Flops are numbered 0 to flop_count()-1 in the bit order of amb_cut_logic's
// state vector. The 64 X-source flops (RAM read data, then the RAM stage) are
// the top 64 numbers. Cell 0 of a chain is the cell next to scan_in, and the
// chains listed by x_chain_mask() belong in the static mask.
//
// Expected responses come from amb_cut_ref and the next_state() function of
// amb_cut_logic, for example through the CUT instance:
//
//   amb_cut_ref #(CHAINS, GROUPS, LANES) cut_ref = new(GROUP_FIRST_CHAIN);
//   cut_ref.shift(shift_en, scan_in);                       // one shift edge
//   cut_ref.capture(capture_en,
//                   u_cut.u_logic.next_state(cut_ref.value, '0));  // one pulse
//   bit_out = cut_ref.scan_out(chain);  // valid where !cut_ref.x_out(chain)
//
// The next state is computed from cut_ref.value before each pulse, so a double
// pulse is two capture() calls. With test points the pattern's enables go to
// both calls:
//
//   cut_ref.capture(capture_en,
//                   u_cut.u_logic.next_state(cut_ref.value, '0, ctrl_en),
//                   obs_en, u_cut.u_logic.observe_nodes(cut_ref.value, ctrl_en));
//
// Observe cell j is flop number flop_count() + j in cells[]. Its value is in
// obs_value[j], and value_of() and x_of() read any cell. The reference starts unknown (every X flag
// set), as the model does at power-up. Call next_state() from one function
// marked no_inline_task, because Verilator copies the whole logic into every
// caller.

package amb_cut_pkg;

  // ==========================================================================
  // Flop counts
  // ==========================================================================

  // 12 lanes give 2,916 flops
  localparam int unsigned DEFAULT_LANES = 12;

  localparam int unsigned LANE_FLOPS = 235;
  localparam int unsigned CONTROL_FLOPS = 32;
  localparam int unsigned RAM_W = 32;
  localparam int unsigned X_FLOPS = 2 * RAM_W;

  // Chain length weights repeat every 16 chains, and every 8 sum to 800
  localparam int unsigned WEIGHT_PERIOD = 16;
  localparam int unsigned WEIGHT_SUM = 1600;

  typedef logic [amb_pkg::MAX_CHAINS-1:0] chain_mask_t;
  typedef logic [RAM_W-1:0] ram_word_t;

  function automatic int unsigned flop_count(int unsigned lanes);
    return lanes * LANE_FLOPS + CONTROL_FLOPS + X_FLOPS;
  endfunction

  function automatic int unsigned functional_count(int unsigned lanes);
    return flop_count(lanes) - X_FLOPS;
  endfunction

  function automatic int unsigned ram_data_flop(int unsigned lanes, int unsigned bit_index);
    return functional_count(lanes) + bit_index;
  endfunction

  function automatic int unsigned ram_stage_flop(int unsigned lanes, int unsigned bit_index);
    return functional_count(lanes) + RAM_W + bit_index;
  endfunction

  function automatic bit is_x_source(int unsigned lanes, int unsigned flop);
    return flop >= functional_count(lanes) && flop < flop_count(lanes);
  endfunction

  // ==========================================================================
  // Chain lengths
  // ==========================================================================

  // Sum of the weights of chains 0 to chain-1, weights 75 to 125
  function automatic longint unsigned weight_prefix(int unsigned chain);
    int unsigned periods = chain / WEIGHT_PERIOD;
    int unsigned partial;
    case (chain % WEIGHT_PERIOD)
      0:       partial = 0;
      1:       partial = 100;
      2:       partial = 225;
      3:       partial = 305;
      4:       partial = 415;
      5:       partial = 505;
      6:       partial = 625;
      7:       partial = 700;
      8:       partial = 800;
      9:       partial = 895;
      10:      partial = 1010;
      11:      partial = 1095;
      12:      partial = 1200;
      13:      partial = 1325;
      14:      partial = 1405;
      default: partial = 1515;
    endcase
    return longint'(periods) * longint'(WEIGHT_SUM) + longint'(partial);
  endfunction

  // One cell per chain, the rest spread by weight
  function automatic int unsigned chain_length(int unsigned chains, int unsigned lanes,
                                               int unsigned chain);
    longint unsigned spare = longint'(flop_count(lanes)) - longint'(chains);
    longint unsigned total = weight_prefix(chains);
    longint unsigned upper;
    longint unsigned lower;
    if (flop_count(lanes) < chains || chain >= chains) return 0;
    upper = spare * weight_prefix(chain + 1) / total;
    lower = spare * weight_prefix(chain) / total;
    return 1 + int'(upper - lower);
  endfunction

  function automatic int unsigned max_chain_length(int unsigned chains, int unsigned lanes);
    int unsigned longest = 0;
    for (int unsigned c = 0; c < chains; c++) begin
      if (chain_length(chains, lanes, c) > longest) longest = chain_length(chains, lanes, c);
    end
    return longest;
  endfunction

  function automatic int unsigned min_chain_length(int unsigned chains, int unsigned lanes);
    int unsigned shortest = flop_count(lanes);
    for (int unsigned c = 0; c < chains; c++) begin
      if (chain_length(chains, lanes, c) < shortest) shortest = chain_length(chains, lanes, c);
    end
    return shortest;
  endfunction

  function automatic bit lanes_fit(int unsigned chains, int unsigned lanes, int unsigned max_len);
    return flop_count(lanes) >= chains && max_chain_length(chains, lanes) <= max_len;
  endfunction

  // Largest lane count up to DEFAULT_LANES whose longest chain fits max_len.
  // The smallest CUT has one lane and 331 flops. It fits from about 420 scan
  // cells in total (CHAINS 25 at MAX_LEN 16, MAX_LEN 51 at CHAINS 8). Below
  // that, one lane is returned and its longest chain exceeds max_len, so a
  // load shifts only part of the longer chains, which amb_cut_ref follows.
  function automatic int unsigned lanes_for(int unsigned chains, int unsigned max_len);
    for (int unsigned lanes = DEFAULT_LANES; lanes > 1; lanes--) begin
      if (lanes_fit(chains, lanes, max_len)) return lanes;
    end
    return 1;
  endfunction

  // ==========================================================================
  // Stitching
  // ==========================================================================

  // Fewest chains that hold the X sources: longest first, then lowest index
  function automatic chain_mask_t x_chain_mask(int unsigned chains, int unsigned lanes);
    chain_mask_t mask = '0;
    int          need = X_FLOPS;
    int unsigned longest = max_chain_length(chains, lanes);
    int unsigned shortest = min_chain_length(chains, lanes);
    if (flop_count(lanes) < chains) return mask;
    for (int unsigned length = longest; length >= shortest && need > 0; length--) begin
      for (int unsigned c = 0; c < chains && need > 0; c++) begin
        if (chain_length(chains, lanes, c) == length) begin
          mask[c] = 1'b1;
          need -= int'(length);
        end
      end
    end
    return mask;
  endfunction

  function automatic int unsigned x_chain_count(int unsigned chains, int unsigned lanes);
    chain_mask_t mask = x_chain_mask(chains, lanes);
    int unsigned count = 0;
    for (int unsigned c = 0; c < chains; c++) count += int'(mask[c]);
    return count;
  endfunction

  // Coprime step that spreads each lane's flops over many chains
  function automatic int unsigned scramble_stride(int unsigned count);
    int unsigned primes[4] = '{97, 89, 83, 79};
    foreach (primes[p]) begin
      if (count % primes[p] != 0) return primes[p];
    end
    return 1;
  endfunction

  // X sources fill the scan-out end of the X chains in ascending chain order,
  // so that a shift never moves an X flag into a functional flop. The other
  // cells take the functional flops in scrambled order. cell_index must be
  // below chain_length().
  function automatic int unsigned chain_cell_flop(int unsigned chains, int unsigned lanes,
                                                  int unsigned chain, int unsigned cell_index);
    chain_mask_t x_mask = x_chain_mask(chains, lanes);
    int unsigned functional = functional_count(lanes);
    int unsigned stride = scramble_stride(functional);
    int unsigned x_used = 0;
    int unsigned functional_used = 0;
    int unsigned length;
    int unsigned x_cells;
    longint unsigned position;

    for (int unsigned c = 0; c <= chain; c++) begin
      length  = chain_length(chains, lanes, c);
      x_cells = 0;
      if (x_mask[c]) x_cells = (length < X_FLOPS - x_used) ? length : X_FLOPS - x_used;
      if (c == chain && cell_index >= length - x_cells) begin
        return functional + x_used + cell_index - (length - x_cells);
      end else if (c == chain) begin
        position = longint'(functional_used) + longint'(cell_index);
        return int'(position * longint'(stride) % longint'(functional));
      end
      x_used += x_cells;
      functional_used += length - x_cells;
    end
    return flop_count(lanes);
  endfunction

  // ==========================================================================
  // Test points
  // ==========================================================================

  // Sites of amb_cut_logic: eight per lane, then one shared control site
  localparam int unsigned MAX_TP = 64;
  localparam int unsigned LANE_SITES = 8;
  localparam int unsigned CONTROL_SITES = 1;
  localparam int unsigned RANKED = 64;

  typedef logic [255:0][7:0] site_table_t;
  typedef logic [255:0] site_kind_t;

  function automatic int unsigned site_count(int unsigned lanes);
    return lanes * LANE_SITES + CONTROL_SITES;
  endfunction

  // Ranked sites of the default build, copied from the output of make
  // fault-tp-sites. Control points take the sites least often at their rarer
  // value, with an OR point where that value is 1. Observe cells take the
  // sites whose flip is least often seen at a scan cell.
  // verilog_format: off
  localparam byte unsigned CTRL_RANK[RANKED] = '{
      45, 13, 29,  5, 21, 12, 37, 20, 61, 69, 77, 85, 44, 93,  4, 28,
      36, 60, 68, 84, 53, 76,  2, 34, 49, 66,  1, 42, 26, 82, 52, 58,
      65, 92, 10, 18, 25, 41, 50, 74, 73, 81, 57, 90, 17, 33, 89,  9,
      96, 16, 48, 24, 75, 56, 32,  0,  3, 64,  8, 19, 11, 59, 91, 83
  };
  localparam bit CTRL_ONE[RANKED] = '{
      1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1,
      1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1,
      1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1,
      1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0, 1'b1, 1'b1, 1'b1, 1'b1, 1'b1
  };
  localparam byte unsigned OBS_RANK[RANKED] = '{
      30, 38, 46,  6, 14, 22, 62, 70, 78, 86, 94, 54, 44, 68, 84, 36,
      52, 20, 76, 92, 12, 60,  4, 28, 47, 45, 39, 37, 42, 19, 34, 27,
      55, 53, 75, 87, 50, 11, 23, 43, 85, 21, 79, 51, 95, 77, 93, 82,
      18, 67, 74, 63, 71,  7, 61,  3, 69,  5, 90, 58,  2, 66, 29, 31
  };
  // verilog_format: on

  // A site number of the default build in this build, -1 where its lane is
  // missing
  function automatic int site_in_build(int unsigned lanes, int unsigned ranked_site);
    int unsigned default_sites = DEFAULT_LANES * LANE_SITES;
    if (ranked_site >= default_sites) return int'(lanes * LANE_SITES + ranked_site - default_sites);
    if (ranked_site / LANE_SITES < lanes) return int'(ranked_site);
    return -1;
  endfunction

  function automatic int unsigned ranked_site(int unsigned position, bit observe);
    if (position >= RANKED) return 0;
    return observe ? int'(OBS_RANK[position]) : int'(CTRL_RANK[position]);
  endfunction

  // Position in the ranked list of test point index, skipping the sites
  // that the build lacks and starting again at the top when it runs out
  function automatic int unsigned ranked_position(int unsigned lanes, int unsigned index,
                                                  bit observe);
    int unsigned usable = 0;
    int unsigned wanted;
    for (int unsigned r = 0; r < RANKED; r++) begin
      if (site_in_build(lanes, ranked_site(r, observe)) >= 0) usable++;
    end
    wanted = index % usable;
    for (int unsigned r = 0; r < RANKED; r++) begin
      if (site_in_build(lanes, ranked_site(r, observe)) < 0) continue;
      if (wanted == 0) return r;
      wanted--;
    end
    return 0;
  endfunction

  function automatic site_table_t ctrl_sites(int unsigned lanes, int unsigned count);
    site_table_t sites = '0;
    for (int unsigned j = 0; j < count; j++) begin
      sites[j] = 8'(site_in_build(lanes, ranked_site(ranked_position(lanes, j, 1'b0), 1'b0)));
    end
    return sites;
  endfunction

  // Bit j set for an OR point, which forces its site to 1
  function automatic site_kind_t ctrl_ones(int unsigned lanes, int unsigned count);
    site_kind_t kind = '0;
    for (int unsigned j = 0; j < count; j++) kind[j] = CTRL_ONE[ranked_position(lanes, j, 1'b0)];
    return kind;
  endfunction

  function automatic site_table_t obs_sites(int unsigned lanes, int unsigned count);
    site_table_t sites = '0;
    for (int unsigned j = 0; j < count; j++) begin
      sites[j] = 8'(site_in_build(lanes, ranked_site(ranked_position(lanes, j, 1'b1), 1'b1)));
    end
    return sites;
  endfunction

  // Observe cells go to the scan-out end of chains shorter than the longest
  // chain, one per chain in each round, in a strided chain order that spreads
  // them over the groups. X chains get none. A load shifts at least the
  // longest chain, so every original cell still receives the same scan-in bit.
  function automatic int unsigned observe_chain(int unsigned chains, int unsigned lanes,
                                                int unsigned index);
    chain_mask_t x_mask = x_chain_mask(chains, lanes);
    int unsigned longest = max_chain_length(chains, lanes);
    int unsigned stride = scramble_stride(chains);
    int unsigned placed = 0;
    int unsigned chain;
    for (int unsigned round = 0; round < longest; round++) begin
      for (int unsigned i = 0; i < chains; i++) begin
        chain = (i * stride) % chains;
        if (x_mask[chain] || chain_length(chains, lanes, chain) + round >= longest) continue;
        if (placed == index) return chain;
        placed++;
      end
    end
    return chains;
  endfunction

  // Cells that the chains can take without growing past the longest
  function automatic int unsigned observe_room(int unsigned chains, int unsigned lanes);
    chain_mask_t x_mask = x_chain_mask(chains, lanes);
    int unsigned longest = max_chain_length(chains, lanes);
    int unsigned room = 0;
    for (int unsigned c = 0; c < chains; c++) begin
      if (!x_mask[c]) room += longest - chain_length(chains, lanes, c);
    end
    return room;
  endfunction

  // Chain length with the observe cells
  function automatic int unsigned scan_length(int unsigned chains, int unsigned lanes,
                                              int unsigned observe_cells, int unsigned chain);
    int unsigned length = chain_length(chains, lanes, chain);
    for (int unsigned j = 0; j < observe_cells; j++) begin
      if (observe_chain(chains, lanes, j) == chain) length++;
    end
    return length;
  endfunction

  // Flop of a cell, observe cell j being flop flop_count() + j
  function automatic int unsigned scan_cell_flop(int unsigned chains, int unsigned lanes,
                                                 int unsigned observe_cells, int unsigned chain,
                                                 int unsigned cell_index);
    int unsigned length = chain_length(chains, lanes, chain);
    int unsigned extra;
    if (cell_index < length) return chain_cell_flop(chains, lanes, chain, cell_index);
    extra = cell_index - length;
    for (int unsigned j = 0; j < observe_cells; j++) begin
      if (observe_chain(chains, lanes, j) != chain) continue;
      if (extra == 0) return flop_count(lanes) + j;
      extra--;
    end
    return flop_count(lanes) + observe_cells;
  endfunction

  // ==========================================================================
  // Random X values
  // ==========================================================================

  function automatic ram_word_t xorshift(ram_word_t value);
    ram_word_t next = value;
    next ^= next << 13;
    next ^= next >> 17;
    next ^= next << 5;
    return next;
  endfunction

  // ==========================================================================
  // Reference capture
  // ==========================================================================

  // The class stays beside the stitching functions it is built from
  /* verilator lint_off DECLFILENAME */
  class amb_cut_ref #(
      int unsigned CHAINS = 256,
      int unsigned GROUPS = 8,
      int unsigned LANES  = DEFAULT_LANES,
      int unsigned TP_OBS = 16
  );

    localparam int unsigned FLOPS = flop_count(LANES);
    localparam int unsigned FUNCTIONAL = functional_count(LANES);
    localparam int unsigned CELLS = FLOPS + TP_OBS;

    typedef logic [FLOPS-1:0] flops_t;
    typedef logic [CHAINS-1:0] chains_t;
    typedef logic [GROUPS-1:0] groups_t;
    typedef logic [TP_OBS-1:0] observe_t;

    flops_t      value;
    flops_t      x_flag;
    observe_t    obs_value;
    observe_t    obs_x_flag;

    // Cells in chain order, chain c at positions first[c] to first[c+1]-1
    int unsigned cells      [   CELLS];
    int unsigned first      [CHAINS+1];
    int unsigned group      [  CHAINS];

    function new(amb_pkg::group_first_t group_first);
      int unsigned position = 0;
      value      = '0;
      x_flag     = '1;
      obs_value  = '0;
      obs_x_flag = '1;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        group[c] = amb_pkg::group_of(c, group_first, GROUPS);
        first[c] = position;
        for (int unsigned i = 0; i < scan_length(CHAINS, LANES, TP_OBS, c); i++) begin
          cells[position] = scan_cell_flop(CHAINS, LANES, TP_OBS, c, i);
          position++;
        end
      end
      first[CHAINS] = position;
    endfunction

    // The observe cells keep their state unless given
    function void set_state(flops_t new_value, flops_t new_x_flag, observe_t new_obs_value = '0,
                            observe_t new_obs_x_flag = '0, bit with_observe = 1'b0);
      value  = new_value;
      x_flag = new_x_flag;
      if (with_observe) begin
        obs_value  = new_obs_value;
        obs_x_flag = new_obs_x_flag;
      end
    endfunction

    function logic value_of(int unsigned flop);
      return (flop < FLOPS) ? value[flop] : obs_value[flop-FLOPS];
    endfunction

    function logic x_of(int unsigned flop);
      return (flop < FLOPS) ? x_flag[flop] : obs_x_flag[flop-FLOPS];
    endfunction

    function void put(int unsigned flop, logic new_value, logic new_x_flag);
      if (flop < FLOPS) begin
        value[flop]  = new_value;
        x_flag[flop] = new_x_flag;
      end else begin
        obs_value[flop-FLOPS]  = new_value;
        obs_x_flag[flop-FLOPS] = new_x_flag;
      end
    endfunction

    // A capture that reads a flagged functional flop flags every captured
    // functional flop. This is pessimistic but never hides an X.
    function logic capture_flag(int unsigned flop, flops_t old_x_flag, logic functional_x);
      if (flop < FUNCTIONAL) return functional_x;
      if (flop < FUNCTIONAL + RAM_W) return 1'b1;
      return old_x_flag[flop-RAM_W];
    endfunction

    // One clock edge, with the model's enable rule. An enabled observe cell
    // captures its site like a functional flop, a disabled one keeps its value.
    function void clock(logic scan_en, chains_t shift_en, groups_t capture_en, chains_t scan_in,
                        flops_t next, observe_t obs_en = '0, observe_t obs_next = '0);
      flops_t      old_x_flag = x_flag;
      logic        functional_x = |old_x_flag[FUNCTIONAL-1:0];
      int unsigned flop;

      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (!(shift_en[c] || capture_en[group[c]])) continue;
        if (scan_en) begin
          for (int unsigned p = first[c+1] - 1; p > first[c]; p--) begin
            put(cells[p], value_of(cells[p-1]), x_of(cells[p-1]));
          end
          put(cells[first[c]], scan_in[c], 1'b0);
        end else begin
          for (int unsigned p = first[c]; p < first[c+1]; p++) begin
            flop = cells[p];
            if (flop < FLOPS) begin
              value[flop]  = next[flop];
              x_flag[flop] = capture_flag(flop, old_x_flag, functional_x);
            end else if (obs_en[flop-FLOPS]) begin
              obs_value[flop-FLOPS]  = obs_next[flop-FLOPS];
              obs_x_flag[flop-FLOPS] = functional_x;
            end
          end
        end
      end
    endfunction

    function void shift(chains_t shift_en, chains_t scan_in);
      clock(1'b1, shift_en, '0, scan_in, '0);
    endfunction

    function void capture(groups_t capture_en, flops_t next, observe_t obs_en = '0,
                          observe_t obs_next = '0);
      clock(1'b0, '0, capture_en, '0, next, obs_en, obs_next);
    endfunction

    function logic scan_out(int unsigned chain);
      if (chain >= CHAINS) $fatal(1, "amb_cut_ref: no chain %0d", chain);
      return value_of(cells[first[chain+1]-1]);
    endfunction

    function logic x_out(int unsigned chain);
      if (chain >= CHAINS) $fatal(1, "amb_cut_ref: no chain %0d", chain);
      return x_of(cells[first[chain+1]-1]);
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
