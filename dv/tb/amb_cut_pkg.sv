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
// pulse is two capture() calls. The reference starts unknown (every X flag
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
      int unsigned LANES  = DEFAULT_LANES
  );

    localparam int unsigned FLOPS = flop_count(LANES);
    localparam int unsigned FUNCTIONAL = functional_count(LANES);

    typedef logic [FLOPS-1:0] flops_t;
    typedef logic [CHAINS-1:0] chains_t;
    typedef logic [GROUPS-1:0] groups_t;

    flops_t      value;
    flops_t      x_flag;

    // Flops in chain order, chain c at positions first[c] to first[c+1]-1
    int unsigned cells  [   FLOPS];
    int unsigned first  [CHAINS+1];
    int unsigned group  [  CHAINS];

    function new(amb_pkg::group_first_t group_first);
      int unsigned position = 0;
      value  = '0;
      x_flag = '1;
      for (int unsigned c = 0; c < CHAINS; c++) begin
        group[c] = amb_pkg::group_of(c, group_first, GROUPS);
        first[c] = position;
        for (int unsigned i = 0; i < chain_length(CHAINS, LANES, c); i++) begin
          cells[position] = chain_cell_flop(CHAINS, LANES, c, i);
          position++;
        end
      end
      first[CHAINS] = position;
    endfunction

    function void set_state(flops_t new_value, flops_t new_x_flag);
      value  = new_value;
      x_flag = new_x_flag;
    endfunction

    // A capture that reads a flagged functional flop flags every captured
    // functional flop. This is pessimistic but never hides an X.
    function logic capture_flag(int unsigned flop, flops_t old_x_flag, logic functional_x);
      if (flop < FUNCTIONAL) return functional_x;
      if (flop < FUNCTIONAL + RAM_W) return 1'b1;
      return old_x_flag[flop-RAM_W];
    endfunction

    // One clock edge, with the model's enable rule
    function void clock(logic scan_en, chains_t shift_en, groups_t capture_en, chains_t scan_in,
                        flops_t next);
      flops_t      old_x_flag = x_flag;
      logic        functional_x = |old_x_flag[FUNCTIONAL-1:0];
      int unsigned flop;

      for (int unsigned c = 0; c < CHAINS; c++) begin
        if (!(shift_en[c] || capture_en[group[c]])) continue;
        if (scan_en) begin
          for (int unsigned p = first[c+1] - 1; p > first[c]; p--) begin
            value[cells[p]]  = value[cells[p-1]];
            x_flag[cells[p]] = x_flag[cells[p-1]];
          end
          value[cells[first[c]]]  = scan_in[c];
          x_flag[cells[first[c]]] = 1'b0;
        end else begin
          for (int unsigned p = first[c]; p < first[c+1]; p++) begin
            flop         = cells[p];
            value[flop]  = next[flop];
            x_flag[flop] = capture_flag(flop, old_x_flag, functional_x);
          end
        end
      end
    endfunction

    function void shift(chains_t shift_en, chains_t scan_in);
      clock(1'b1, shift_en, '0, scan_in, '0);
    endfunction

    function void capture(groups_t capture_en, flops_t next);
      clock(1'b0, '0, capture_en, '0, next);
    endfunction

    function logic scan_out(int unsigned chain);
      if (chain >= CHAINS) $fatal(1, "amb_cut_ref: no chain %0d", chain);
      return value[cells[first[chain+1]-1]];
    endfunction

    function logic x_out(int unsigned chain);
      if (chain >= CHAINS) $fatal(1, "amb_cut_ref: no chain %0d", chain);
      return x_flag[cells[first[chain+1]-1]];
    endfunction

  endclass
  /* verilator lint_on DECLFILENAME */

endpackage
