// ============================================================================
// amb_model_dpi.c : DPI-C wrappers of the reference model
// ============================================================================

#include <string.h>

#include "amb_model.h"
#include "svdpi.h"

// Vectors cross the DPI at the largest build width. Outputs are cleared in
// full first, because the simulator passes the whole declared width.
#define DPI_CHAIN_WORDS AMB_CHAIN_WORDS
#define DPI_WIDE_WORDS  AMB_WIDE_WORDS

// Simulators may compile this file as C++
#ifdef __cplusplus
extern "C" {
#endif

// ----------------------------------------------------------------------------
// Build and configuration
// ----------------------------------------------------------------------------

int amb_dpi_new(int chains, int max_len, int prpg_w, int misr_w, int groups,
                int channels, int seeds, int intervals, int store_words) {
  return amb_model_new(chains, max_len, prpg_w, misr_w, groups, channels, seeds,
                       intervals, store_words);
}

int amb_dpi_set_group_first(int h, int group, int first_chain) {
  return amb_model_set_group_first(h, group, first_chain);
}

int amb_dpi_set_tp_build(int h, int phases, int tp_ctrl, int tp_obs) {
  return amb_model_set_tp_build(h, phases, tp_ctrl, tp_obs);
}

int amb_dpi_set_pwr_limit(int h, int pwr_limit) { return amb_model_set_pwr_limit(h, pwr_limit); }

void amb_dpi_free(int h) { amb_model_free(h); }

void amb_dpi_reset(int h) { amb_model_reset(h); }

int amb_dpi_reg_write(int h, int addr, unsigned int data) {
  return amb_model_reg_write(h, addr, data);
}

unsigned int amb_dpi_reg_read(int h, int addr) { return amb_model_reg_read(h, addr); }

void amb_dpi_store_write(int h, int word, unsigned int lo, unsigned int hi) {
  amb_model_store_write(h, word, lo, hi);
}

void amb_dpi_store_write_lane(int h, int word, int lane, unsigned int data) {
  amb_model_store_write_lane(h, word, lane, data);
}

unsigned int amb_dpi_store_read_lane(int h, int word, int lane) {
  return amb_model_store_read_lane(h, word, lane);
}

int amb_dpi_config_check(int h) { return amb_model_config_check(h); }

// ----------------------------------------------------------------------------
// Session
// ----------------------------------------------------------------------------

int amb_dpi_session_start(int h) { return amb_model_session_start(h); }

int amb_dpi_tp_phase(int h, int pattern) { return amb_model_tp_phase(h, pattern); }

unsigned int amb_dpi_tp_enable(int h, int kind, int pattern, int word) {
  return amb_model_tp_enable(h, kind, pattern, word);
}

int amb_dpi_next_tick(int h, svBitVecVal *scan_in, svBitVecVal *shift_en) {
  uint32_t data[DPI_CHAIN_WORDS]   = {0};
  uint32_t enable[DPI_CHAIN_WORDS] = {0};
  int      status                  = amb_model_next_tick(h, data, enable, NULL);
  memcpy(scan_in, data, sizeof(data));
  memcpy(shift_en, enable, sizeof(enable));
  return status;
}

int amb_dpi_tick_info(int h, int field) { return amb_model_tick_info(h, field); }

int amb_dpi_observe(int h, const svBitVecVal *scan_out, svBitVecVal *chan_out) {
  uint32_t sample[DPI_CHAIN_WORDS];
  uint32_t channel = 0;
  memcpy(sample, scan_out, sizeof(sample));
  int status  = amb_model_observe(h, sample, &channel);
  chan_out[0] = channel;
  return status;
}

void amb_dpi_last_slice(int h, svBitVecVal *slice) {
  uint32_t bits[DPI_CHAIN_WORDS] = {0};
  amb_model_last_slice(h, bits);
  memcpy(slice, bits, sizeof(bits));
}

int amb_dpi_patterns(int h) { return amb_model_patterns(h); }

int amb_dpi_total_ticks(int h) { return amb_model_total_ticks(h); }

int amb_dpi_session_active(int h) { return amb_model_session_active(h); }

void amb_dpi_ring_state(int h, svBitVecVal *ring) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  amb_model_ring_state(h, bits);
  memcpy(ring, bits, sizeof(bits));
}

void amb_dpi_misr_state(int h, svBitVecVal *misr) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  amb_model_misr_state(h, bits);
  memcpy(misr, bits, sizeof(bits));
}

// ----------------------------------------------------------------------------
// Intervals
// ----------------------------------------------------------------------------

int amb_dpi_intervals_done(int h) { return amb_model_intervals_done(h); }

int amb_dpi_signature(int h, int interval, svBitVecVal *signature) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  int      status               = amb_model_signature(h, interval, bits);
  memcpy(signature, bits, sizeof(bits));
  return status;
}

int amb_dpi_golden_match(int h, int interval) { return amb_model_golden_match(h, interval); }

int amb_dpi_fail_interval(int h) { return amb_model_fail_interval(h); }

unsigned int amb_dpi_sig_word(int h, int interval, int index) {
  return amb_model_sig_word(h, interval, index);
}

int amb_dpi_sig_words(int h) { return amb_model_sig_words(h); }

// ----------------------------------------------------------------------------
// Top-up
// ----------------------------------------------------------------------------

int amb_dpi_words_per_load(int h) { return amb_model_words_per_load(h); }

int amb_dpi_warmup(int h) { return amb_model_warmup(h); }

int amb_dpi_inject_cell(int h, int channel) { return amb_model_inject_cell(h, channel); }

int amb_dpi_chan_push(int h, unsigned int word) { return amb_model_chan_push(h, word); }

int amb_dpi_chan_consumed(int h) { return amb_model_chan_consumed(h); }

void amb_dpi_cube_clear(int h) { amb_model_cube_clear(h); }

int amb_dpi_cube_set(int h, int tick, int chain, int value) {
  return amb_model_cube_set(h, tick, chain, value);
}

int amb_dpi_cube_solve(int h) { return amb_model_cube_solve(h); }

unsigned int amb_dpi_cube_word(int h, int index) { return amb_model_cube_word(h, index); }

// ----------------------------------------------------------------------------
// Stand-alone functions
// ----------------------------------------------------------------------------

int amb_dpi_default_poly(int width, svBitVecVal *poly) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  int      status               = amb_default_poly(width, bits);
  memcpy(poly, bits, sizeof(bits));
  return status;
}

int amb_dpi_ps_vector(int prpg_w, int chains, int output_index, svBitVecVal *vector) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  int      status               = amb_ps_vector(prpg_w, chains, output_index, bits);
  memcpy(vector, bits, sizeof(bits));
  return status;
}

int amb_dpi_compactor_column(int outputs, int chains, int chain, svBitVecVal *column) {
  uint32_t bits[DPI_WIDE_WORDS] = {0};
  int      status               = amb_compactor_column(outputs, chains, chain, bits);
  memcpy(column, bits, sizeof(bits));
  return status;
}

#ifdef __cplusplus
}
#endif
