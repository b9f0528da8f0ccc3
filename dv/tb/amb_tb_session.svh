// ============================================================================
// amb_tb_session.svh : session set-up shared by the amb_top benches
// ============================================================================

// Included in the session class of a bench whose module declares clk, rng,
// apb, store, cfg, golden, cut_x_flag, LANES, CUT_FLOPS, cut_ref_t and the
// tile wrapper instance bench

    // ========================================================================
    // CUT reference
    // ========================================================================

    // The only caller of the CUT logic, because Verilator copies it into each
    function automatic void reference_pulse(cut_ref_t cut_ref, group_vec_t groups, tp_ctrl_t ctrl,
                                            tp_obs_t obs);
      /*verilator no_inline_task*/
      cut_ref.capture(groups, bench.cut.u_logic.next_state(cut_ref.value, '0, ctrl), obs,
                      bench.cut.u_logic.observe_nodes(cut_ref.value, ctrl));
    endfunction

    // One pulse of each capture cycle, in the order the capture window gives,
    // with the test-point enables of the pattern. A launch-on-shift capture
    // sees the state after the launch, which is the last shift, so it is one
    // simultaneous pulse like a stuck-at capture.
    function automatic void reference_capture(cut_ref_t cut_ref, tp_ctrl_t ctrl, tp_obs_t obs);
      group_vec_t enable = cfg.group_enable[GROUPS-1:0];
      if (!cfg.stagger || cfg.launch_on_shift) begin
        for (int unsigned pulse = 0; pulse < cfg.pulses(); pulse++) begin
          reference_pulse(cut_ref, enable, ctrl, obs);
        end
      end else begin
        for (int unsigned g = 0; g < GROUPS; g++) begin
          if (!enable[g]) continue;
          for (int unsigned pulse = 0; pulse < cfg.pulses(); pulse++) begin
            reference_pulse(cut_ref, group_vec_t'(1) << g, ctrl, obs);
          end
        end
      end
    endfunction

    // The session starts from the CUT's present state, so a power-up X in a
    // functional flop is replaced first: it would flag every later capture.
    task automatic make_cut_known();
      logic [CUT_FLOPS-1:0] value;
      if (cut_x_flag[amb_cut_pkg::functional_count(LANES)-1:0] == '0) return;
      for (int unsigned f = 0; f < CUT_FLOPS; f += 64) begin
        word_t word = rng.next();
        for (int unsigned b = 0; b < 64 && f + b < CUT_FLOPS; b++) value[f+b] = word[b];
      end
      @(negedge clk);
      bench.cut.force_state(value, '0);
      @(negedge clk);
    endtask

    // ========================================================================
    // Store
    // ========================================================================

    task automatic store_put(int unsigned word);
      if (word < STORE_WORDS) apb.store_write(word, store.words[word]);
    endtask

    function automatic word_t dump_marker(int unsigned word);
      return 64'hDEAD_0000_0000_0000 | 64'(word);
    endfunction

    // Seeds and the enabled masks of cfg
    task automatic store_session();
      store.put_session(cfg);
      foreach (cfg.seeds[j]) begin
        for (int unsigned w = 0; w < SW; w++) begin
          store_put(cfg.seed_base + j * SW + w);
        end
      end
      if (cfg.static_mask_enable) begin
        for (int unsigned w = 0; w < CW; w++) store_put(cfg.smask_base + w);
      end
      if (cfg.pattern_mask_enable) begin
        for (int unsigned w = 0; w < cfg.pmask_count * (CW + 1); w++) begin
          store_put(cfg.pmask_base + w);
        end
      end
    endtask

    // Goldens, and a marker in the dump region that shows a signature that
    // was never written
    task automatic store_goldens();
      foreach (golden[k]) store.put_sig(cfg.gold_base, k, golden[k]);
      for (int unsigned w = 0; w < golden.size() * MW; w++) begin
        store_put(cfg.gold_base + w);
      end
      for (int unsigned w = 0; w < cfg.intervals * MW; w++) begin
        apb.store_write(cfg.dump_base + w, dump_marker(w));
      end
    endtask

    // Signature that the block dumped for interval k
    task automatic read_dump(int k, output sig_t dumped);
      word_t word;
      for (int unsigned w = 0; w < MW; w++) begin
        apb.store_read(cfg.dump_base + k * MW + w, word);
        store.words[cfg.dump_base+k*MW+w] = word;
      end
      dumped = store.get_sig(cfg.dump_base, k);
    endtask
