# ============================================================================
# formal.mk : SymbiYosys proofs of the unit properties
# ============================================================================

FORMAL_JOBS ?= 2

# unit:property, one proof each
FORMAL_PROOFS := \
  amb_hold:shift_within_chains \
  amb_hold:shift_within_chains_c13 \
  amb_hold:held_count \
  amb_hold:held_dropped \
  amb_hold:zero_hold_any_stride \
  amb_occ:capture_after_settle \
  amb_occ:capture_after_settle_p2 \
  amb_occ:capture_after_settle_p4 \
  amb_occ:abort_quiet \
  amb_occ:abort_quiet_p2 \
  amb_occ:abort_quiet_p4 \
  amb_occ:los_launch_edge_p1 \
  amb_occ:los_launch_edge_p2 \
  amb_occ:los_launch_edge_p4 \
  amb_occ:los_settle_p1 \
  amb_occ:los_settle_p2 \
  amb_occ:los_settle_p4 \
  amb_xmask:dropped_chain_unseen \
  amb_decomp:no_overflow \
  amb_decomp:no_underflow \
  amb_decomp:word_order \
  amb_misr:word_order \
  amb_misr:no_extra_word \
  amb_misr:no_lost_word \
  amb_misr:slice_not_displaced \
  amb_mem_arb:one_grant \
  amb_mem_arb:apb_wait_bound \
  amb_mem:upset_flagged \
  amb_mem:written_not_flagged \
  amb_hs4:req_held_until_ack \
  amb_hs4:ack_sampled_after_reset \
  amb_seq:req_held_until_ack \
  amb_seq:abort_to_idle \
  amb_seq:no_hold_after_close \
  amb_seq:refusal_quiet \
  amb_seq:no_shift_before_load \
  amb_bisect:replay_limit \
  amb_bisect:answer_in_interval \
  amb_bisect:answer_edge \
  amb_bisect:bounds_narrow \
  amb_tp:enables_follow_table \
  amb_tp:enables_follow_table_p1 \
  amb_tp:enables_follow_table_p4 \
  amb_tp:switch_rule \
  amb_tp:switch_rule_p4 \
  amb_ijtag:no_command_before_capture \
  amb_ijtag:one_command_per_update \
  amb_ijtag:closed_segment_one_bit \
  amb_sched:grant_within_limit \
  amb_sched:no_lost_grant \
  amb_sched:no_early_grant \
  amb_sched:one_grant \
  amb_sched:no_stale_grant \
  amb_sched_bounded:charged_within_limit \
  amb_sched_bounded:oldest_progress

# The signature word-order proof takes two to six minutes, the 13-chain
# rotation proof one to twelve and the test-point proofs at four phases about
# one each, so they run in formal only. The 8-chain rotation proof and the
# test-point proofs at one and three phases stay in the sample.
# The bounded charged-sum proof of the scheduler takes two to three
# minutes, so it also runs in formal only.
FORMAL_CI_PROOFS ?= $(filter-out amb_misr:word_order amb_hold:shift_within_chains_c13 \
                      amb_tp:enables_follow_table_p4 amb_tp:switch_rule_p4 \
                      amb_sched_bounded:charged_within_limit,$(FORMAL_PROOFS))

.PHONY: formal formal-ci formal-mutants

# Every proof prints one PASS or FAIL line, and a missing line counts as a FAIL
define run_formal
	@mkdir -p $(BUILD_DIR)/formal
	@printf '%s\n' $(1) | tr ':' ' ' | \
	  xargs -P $(FORMAL_JOBS) -n 2 bash dv/formal/prove.sh | tee $(BUILD_DIR)/formal/$(2).txt
	@expected=$(words $(1)); \
	passed=$$(grep -c '^PASS formal-' $(BUILD_DIR)/formal/$(2).txt); \
	echo "$(2): $$passed of $$expected proofs passed"; \
	[ "$$passed" -eq "$$expected" ] && ! grep -q '^FAIL' $(BUILD_DIR)/formal/$(2).txt
endef

formal:
	$(call run_formal,$(FORMAL_PROOFS),formal)

formal-ci:
	$(call run_formal,$(FORMAL_CI_PROOFS),formal-ci)

# Each row of mutants.tsv breaks one RTL line in a copy and must fail its proof
formal-mutants:
	@bash dv/formal/mutate.sh dv/formal/mutants.tsv
