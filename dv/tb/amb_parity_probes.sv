// ============================================================================
// amb_parity_probes.sv : internal flops reached by parity upsets
// ============================================================================

// The paths below are the only places where the testbench names flops inside
// amb_top. A build without AMB_PARITY_PROBES (make TB_PARITY_PROBES=0) ties
// the probes off, and every upset then fails the test that asked for it, so
// that an RTL without these flops still builds for the other tests.

`define AMB_PROBE_DUT        amb_tb_top.bench.dut
`define AMB_PROBE_SRAM(b, l) `AMB_PROBE_DUT.u_mem.g_bank[b].g_lane[l].u_sram
`define AMB_PROBE_WORDS(b, l) `AMB_PROBE_SRAM(b, l).memory
`define AMB_PROBE_SHADOW     `AMB_PROBE_DUT.u_regs.u_regfile
`define AMB_PROBE_CFG        `AMB_PROBE_SHADOW.cfg_q
`define AMB_PROBE_PHASES     `AMB_PROBE_SHADOW.u_phase_table

// Flips one bit of a field flop, which must hold that bit in this build
`define AMB_PROBE_FLIP(field, bit_index) \
  begin \
    if ((bit_index) < $bits(field)) field[bit_index] <= !field[bit_index]; \
    else done = 0; \
  end

module amb_parity_probes
  import amb_pkg::*;
  import amb_tb_pkg::*;
(
  output logic [1:0][1:0]        sram_read_o,
  output logic [1:0][1:0]        sram_access_o,
  output logic [1:0][1:0][15:0]  sram_index_o,
  output logic [1:0][1:0]        grant_read_o,
  output logic [1:0][1:0]        grant_access_o,
  output logic [1:0][1:0][15:0]  grant_index_o,
  output logic [READERS-1:0]     store_err_o,
  output logic                   config_err_o,
  output logic                   parity_stop_o
);

  int unsigned upsets;

`ifdef AMB_PARITY_PROBES

  localparam bit AVAILABLE = 1;

  // ==========================================================================
  // Store port and reports
  // ==========================================================================

  for (genvar b = 0; b < 2; b++) begin : g_bank
    for (genvar l = 0; l < 2; l++) begin : g_lane
      assign sram_read_o[b][l]   = `AMB_PROBE_SRAM(b, l).req_i && !`AMB_PROBE_SRAM(b, l).we_i;
      assign sram_access_o[b][l] = `AMB_PROBE_SRAM(b, l).req_i;
      assign sram_index_o[b][l]  = 16'(`AMB_PROBE_SRAM(b, l).addr_i);
    end
  end

  // Accesses in their grant cycle, which the macro inputs take a cycle later
  for (genvar b = 0; b < 2; b++) begin : g_grant
    for (genvar l = 0; l < 2; l++) begin : g_lane
      assign grant_access_o[b][l] = `AMB_PROBE_DUT.u_mem.g_bank[b].access &&
                                    `AMB_PROBE_DUT.u_mem.g_bank[b].lane_en[l];
      assign grant_read_o[b][l]   = grant_access_o[b][l] && !`AMB_PROBE_DUT.u_mem.g_bank[b].write;
      assign grant_index_o[b][l]  = 16'(`AMB_PROBE_DUT.u_mem.g_bank[b].addr);
    end
  end

  for (genvar r = 0; r < READERS; r++) begin : g_reader
    assign store_err_o[r] = `AMB_PROBE_DUT.store_err[r].valid;
  end

  assign config_err_o  = `AMB_PROBE_DUT.shadow_timing_fail || `AMB_PROBE_DUT.shadow_parity.fail;
  assign parity_stop_o = `AMB_PROBE_DUT.parity_stop;

  // ==========================================================================
  // SRAM model words
  // ==========================================================================

  // Lane word as stored: {odd, even, data}
  function automatic bit [33:0] lane_image(int unsigned word, int unsigned lane);
    int unsigned index = word / 2;
    case ({word[0], lane[0]})
      2'b00:   return 34'(`AMB_PROBE_WORDS(0, 0)[index]);
      2'b01:   return 34'(`AMB_PROBE_WORDS(0, 1)[index]);
      2'b10:   return 34'(`AMB_PROBE_WORDS(1, 0)[index]);
      default: return 34'(`AMB_PROBE_WORDS(1, 1)[index]);
    endcase
  endfunction

  task automatic flip_store(int unsigned word, int unsigned lane, int unsigned position);
    int unsigned index = word / 2;
    upsets++;
    case ({word[0], lane[0]})
      2'b00:   `AMB_PROBE_WORDS(0, 0)[index][position] <= !`AMB_PROBE_WORDS(0, 0)[index][position];
      2'b01:   `AMB_PROBE_WORDS(0, 1)[index][position] <= !`AMB_PROBE_WORDS(0, 1)[index][position];
      2'b10:   `AMB_PROBE_WORDS(1, 0)[index][position] <= !`AMB_PROBE_WORDS(1, 0)[index][position];
      default: `AMB_PROBE_WORDS(1, 1)[index][position] <= !`AMB_PROBE_WORDS(1, 1)[index][position];
    endcase
  endtask

  // ==========================================================================
  // Static mask
  // ==========================================================================

  // Position 0 to 31 is a chain of the 32-bit mask lane, 32 and 33 its even
  // and odd parity flop. The parity flops of word w are {odd1, even1, odd0,
  // even0}, as store_parity orders them.
  task automatic flip_smask(int unsigned lane, int unsigned position);
    int unsigned word   = lane / 2;
    int unsigned parity = 2 * (lane % 2) + position - 32;
    upsets++;
    if (position < 32) begin
      `AMB_PROBE_DUT.u_xmask.static_q[32*lane+position] <= !`AMB_PROBE_DUT.u_xmask.static_q[32*lane+position];
    end else begin
      `AMB_PROBE_DUT.u_xmask.static_par_q[word][parity] <= !`AMB_PROBE_DUT.u_xmask.static_par_q[word][parity];
    end
  endtask

  // ==========================================================================
  // Reader buffers
  // ==========================================================================

  // A channel-word pop in the last cycle, when amb_decomp asserts that the
  // new head is the entry behind the old one
  logic channel_popped_q;

  always_ff @(posedge `AMB_PROBE_DUT.clk_i) begin
    channel_popped_q <= `AMB_PROBE_DUT.u_decomp.pop && `AMB_PROBE_DUT.u_decomp.count_q > 1;
  end

  // Only the data bits that a reader keeps exist as flops, so position is
  // taken modulo their count. With parity set, position picks one of the
  // buffer's parity flops instead: bit position % 4 of word position / 4,
  // {odd1, even1, odd0, even0} per word.
  task automatic flip_buffer(buffer_e buffer, int unsigned position, bit parity);
    int unsigned word = position / 4;
    int unsigned pair = position % 4;
    upsets++;
    case ({buffer, parity})
      {BUFFER_SEED, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_prpg.seed_q);
        `AMB_PROBE_DUT.u_prpg.seed_q[bit_index] <= !`AMB_PROBE_DUT.u_prpg.seed_q[bit_index];
      end
      {BUFFER_SEED, 1'b1}: `AMB_PROBE_DUT.u_prpg.seed_par_q[word][pair] <= !`AMB_PROBE_DUT.u_prpg.seed_par_q[word][pair];
      {BUFFER_HEADER, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_xmask.hdr_q);
        `AMB_PROBE_DUT.u_xmask.hdr_q[bit_index] <= !`AMB_PROBE_DUT.u_xmask.hdr_q[bit_index];
      end
      {BUFFER_HEADER, 1'b1}: `AMB_PROBE_DUT.u_xmask.hdr_par_q[pair%2] <= !`AMB_PROBE_DUT.u_xmask.hdr_par_q[pair%2];
      {BUFFER_MASK_STAGE, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_xmask.stage_q);
        `AMB_PROBE_DUT.u_xmask.stage_q[bit_index] <= !`AMB_PROBE_DUT.u_xmask.stage_q[bit_index];
      end
      {BUFFER_MASK_STAGE, 1'b1}: `AMB_PROBE_DUT.u_xmask.stage_par_q[word][pair] <= !`AMB_PROBE_DUT.u_xmask.stage_par_q[word][pair];
      {BUFFER_MASK_IN_USE, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_xmask.current_q);
        `AMB_PROBE_DUT.u_xmask.current_q[bit_index] <= !`AMB_PROBE_DUT.u_xmask.current_q[bit_index];
      end
      {BUFFER_MASK_IN_USE, 1'b1}: `AMB_PROBE_DUT.u_xmask.current_par_q[word][pair] <= !`AMB_PROBE_DUT.u_xmask.current_par_q[word][pair];
      {BUFFER_GOLD, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_misr.gold_q);
        `AMB_PROBE_DUT.u_misr.gold_q[bit_index] <= !`AMB_PROBE_DUT.u_misr.gold_q[bit_index];
      end
      {BUFFER_GOLD, 1'b1}: `AMB_PROBE_DUT.u_misr.gold_par_q[word][pair] <= !`AMB_PROBE_DUT.u_misr.gold_par_q[word][pair];
      {BUFFER_STREAM, 1'b0}: begin
        int unsigned bit_index = position % $bits(`AMB_PROBE_DUT.u_decomp.current_q);
        `AMB_PROBE_DUT.u_decomp.current_q[bit_index] <= !`AMB_PROBE_DUT.u_decomp.current_q[bit_index];
      end
      {BUFFER_STREAM, 1'b1}: `AMB_PROBE_DUT.u_decomp.current_par_q[pair] <= !`AMB_PROBE_DUT.u_decomp.current_par_q[pair];
      {BUFFER_CHANNEL_WORD, 1'b0}: begin
        int unsigned bit_index = position % CHANNELS;
        // Flip the head only after a cycle without a pop, because a flip in
        // the cycle after a pop trips the order assertion before the parity
        // check can act.
        while (channel_popped_q) @(negedge `AMB_PROBE_DUT.clk_i);
        `AMB_PROBE_DUT.u_decomp.buffer_q[0][bit_index] <= !`AMB_PROBE_DUT.u_decomp.buffer_q[0][bit_index];
      end
      default: `AMB_PROBE_DUT.u_decomp.buffer_par_q[0][pair%2] <= !`AMB_PROBE_DUT.u_decomp.buffer_par_q[0][pair%2];
    endcase
  endtask

  // ==========================================================================
  // Shadow
  // ==========================================================================

  // Bit 32 is the parity flop of the register, 0 to 31 a bit of its read
  // image, which lives in the field flops of the shadow. A bit that the build
  // does not keep has no flop and fails the test that asks for it.
  task automatic flip_shadow(int unsigned index, int unsigned position);
    int unsigned b = position;
    bit          done = 1;
    upsets++;
    if (position >= 32) begin
      if (index == 'h34 || (index >= 'h80 && index <= 'hAF)) begin
        `AMB_PROBE_PHASES.shadow_parity_q[index] <= !`AMB_PROBE_PHASES.shadow_parity_q[index];
      end else begin
        `AMB_PROBE_SHADOW.shadow_parity_q[index] <= !`AMB_PROBE_SHADOW.shadow_parity_q[index];
      end
      return;
    end
    case (index)
      'h20: begin
        case (b)
          0:       begin `AMB_PROBE_CFG.topup <= !`AMB_PROBE_CFG.topup; end
          1:       begin `AMB_PROBE_CFG.plain <= !`AMB_PROBE_CFG.plain; end
          2, 3:    `AMB_PROBE_FLIP(`AMB_PROBE_CFG.divider, b - 2)
          4:       begin `AMB_PROBE_CFG.double_pulse <= !`AMB_PROBE_CFG.double_pulse; end
          5:       begin `AMB_PROBE_CFG.stagger <= !`AMB_PROBE_CFG.stagger; end
          6:       begin `AMB_PROBE_CFG.launch_on_shift <= !`AMB_PROBE_CFG.launch_on_shift; end
          8:       begin `AMB_PROBE_CFG.static_mask_enable <= !`AMB_PROBE_CFG.static_mask_enable; end
          9:       begin `AMB_PROBE_CFG.pattern_mask_enable <= !`AMB_PROBE_CFG.pattern_mask_enable; end
          10:      begin `AMB_PROBE_CFG.dump_enable <= !`AMB_PROBE_CFG.dump_enable; end
          11:      begin `AMB_PROBE_CFG.stream_from_store <= !`AMB_PROBE_CFG.stream_from_store; end
          12:      begin `AMB_PROBE_CFG.sig_unload <= !`AMB_PROBE_CFG.sig_unload; end
          default: if (b >= 16 && b < 16 + GROUPS) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.group_enable, b - 16) else done = 0;
        endcase
      end
      'h21: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.length, b)
      'h22: begin
        if (b < 4) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.settle, b)
        else if (b < 8) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.dead, b - 4)
        else if (b < 12) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.gap, b - 8)
        else done = 0;
      end
      'h23: begin
        if (b / 3 < GROUPS) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.k[b/3], b % 3)
        else done = 0;
      end
      'h24: if (b < 16) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.hold, b) else `AMB_PROBE_FLIP(`AMB_PROBE_CFG.stride, b - 16)
      'h25: if (b < 16) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.interval_length, b) else `AMB_PROBE_FLIP(`AMB_PROBE_CFG.intervals, b - 16)
      'h26: if (b < 16) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.reseed_period, b) else `AMB_PROBE_FLIP(`AMB_PROBE_CFG.seed_count, b - 16)
      'h27: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.channels, b)
      'h28: if (b < 16) `AMB_PROBE_FLIP(`AMB_PROBE_CFG.pwr_timeout, b) else `AMB_PROBE_FLIP(`AMB_PROBE_CFG.quiesce_timeout, b - 16)
      'h29: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.reset_timeout, b)
      'h2A: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.watchdog, b)
      'h2C: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.seed_base, b)
      'h2D: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.gold_base, b)
      'h2E: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.dump_base, b)
      'h2F: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.smask_base, b)
      'h30: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.pmask_base, b)
      'h31: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.pmask_count, b)
      'h32: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.stream_base, b)
      'h33: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.stream_words, b)
      'h34: `AMB_PROBE_FLIP(`AMB_PROBE_PHASES.shadow_q.phases, b)
      'h35: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.pwr_units, b)
      'h36: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.bisect_interval, b)
      'h37: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.bisect_base, b)
      'h40, 'h41, 'h42, 'h43: `AMB_PROBE_FLIP(`AMB_PROBE_CFG.poly, 32 * (index - 'h40) + b)
      default: begin
        if (index >= 'h80 && index <= 'h87) `AMB_PROBE_FLIP(`AMB_PROBE_PHASES.shadow_q.start[index-'h80], b)
        else if (index >= 'h90 && index <= 'h9F)
          `AMB_PROBE_FLIP(`AMB_PROBE_PHASES.shadow_q.ctrl[(index-'h90)/2], 32 * ((index - 'h90) % 2) + b)
        else if (index >= 'hA0 && index <= 'hAF)
          `AMB_PROBE_FLIP(`AMB_PROBE_PHASES.shadow_q.obs[(index-'hA0)/2], 32 * ((index - 'hA0) % 2) + b)
        else done = 0;
      end
    endcase
    if (!done) tb_error($sformatf("register %02h bit %0d has no shadow flop to upset", index, b));
  endtask

  // ==========================================================================
  // Sequencer state
  // ==========================================================================

  function automatic seq_state_e seq_state();
    return `AMB_PROBE_DUT.seq_state;
  endfunction

`else

  localparam bit AVAILABLE = 0;

  assign sram_read_o    = '0;
  assign sram_access_o  = '0;
  assign sram_index_o   = '0;
  assign grant_read_o   = '0;
  assign grant_access_o = '0;
  assign grant_index_o  = '0;
  assign store_err_o    = '0;
  assign config_err_o   = 1'b0;
  assign parity_stop_o  = 1'b0;

  function automatic void missing(string what);
    tb_error($sformatf("%s cannot be reached: this build has no parity probes (TB_PARITY_PROBES=0)", what));
  endfunction

  function automatic bit [33:0] lane_image(int unsigned word, int unsigned lane);
    missing($sformatf("SRAM model word %0d lane %0d", word, lane));
    return '0;
  endfunction

  task automatic flip_store(int unsigned word, int unsigned lane, int unsigned position);
    missing($sformatf("SRAM model word %0d lane %0d", word, lane));
  endtask

  task automatic flip_smask(int unsigned lane, int unsigned position);
    missing("the static mask flops");
  endtask

  task automatic flip_buffer(buffer_e buffer, int unsigned position, bit parity);
    missing($sformatf("the %s", buffer_name(buffer)));
  endtask

  task automatic flip_shadow(int unsigned index, int unsigned position);
    missing($sformatf("the shadow of register %02h", index));
  endtask

  function automatic seq_state_e seq_state();
    missing("the sequencer state");
    return SEQ_IDLE;
  endfunction

`endif

  bit available = AVAILABLE;

endmodule

`undef AMB_PROBE_FLIP
`undef AMB_PROBE_PHASES
`undef AMB_PROBE_CFG
`undef AMB_PROBE_SHADOW
`undef AMB_PROBE_WORDS
`undef AMB_PROBE_SRAM
`undef AMB_PROBE_DUT
