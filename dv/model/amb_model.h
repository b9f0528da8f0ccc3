// ============================================================================
// amb_model.h : Amble-LBIST reference model API
// ============================================================================

#ifndef AMB_MODEL_H
#define AMB_MODEL_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

// ----------------------------------------------------------------------------
// Limits and vector sizes
// ----------------------------------------------------------------------------

// Wide values are arrays of uint32_t, least significant word first, which is
// the svBitVecVal layout. A chain vector holds ceil(CHAINS/32) words, a ring,
// MISR, polynomial or column vector holds ceil(width/32) words.

#define AMB_MAX_CHAINS     1024
#define AMB_MAX_LEN        4096
#define AMB_MAX_PRPG_W     128
#define AMB_MAX_MISR_W     128
#define AMB_MAX_GROUPS     8
#define AMB_MAX_CHANNELS   16
#define AMB_MAX_SEEDS      256
#define AMB_MAX_INTERVALS  256
#define AMB_MAX_STORE      4096
#define AMB_MAX_MODELS     16
#define AMB_MAX_PHASES     8
#define AMB_MAX_TP         64
#define AMB_MAX_WORDS      (AMB_MAX_LEN + 2 * AMB_MAX_PRPG_W)

#define AMB_CHAIN_WORDS    (AMB_MAX_CHAINS / 32)
#define AMB_WIDE_WORDS     (AMB_MAX_PRPG_W / 32)

// ----------------------------------------------------------------------------
// Programming registers
// ----------------------------------------------------------------------------

#define AMB_REG_MODE          0x080
#define AMB_REG_LENGTH        0x084
#define AMB_REG_CAPTURE       0x088
#define AMB_REG_SHAPE         0x08C
#define AMB_REG_HOLD          0x090
#define AMB_REG_PATTERNS      0x094
#define AMB_REG_RESEED        0x098
#define AMB_REG_TOPUP         0x09C
#define AMB_REG_TIMEOUT0      0x0A0
#define AMB_REG_TIMEOUT1      0x0A4
#define AMB_REG_WATCHDOG      0x0A8
#define AMB_REG_SEED_BASE     0x0B0
#define AMB_REG_GOLD_BASE     0x0B4
#define AMB_REG_DUMP_BASE     0x0B8
#define AMB_REG_SMASK_BASE    0x0BC
#define AMB_REG_PMASK_BASE    0x0C0
#define AMB_REG_PMASK_COUNT   0x0C4
#define AMB_REG_STREAM_BASE   0x0C8
#define AMB_REG_STREAM_WORDS  0x0CC
#define AMB_REG_POLY0         0x100
#define AMB_REG_TP_PHASES     0x0D0
#define AMB_REG_POWER         0x0D4
#define AMB_REG_TP_START0     0x200
#define AMB_REG_TP_CTRL0      0x240
#define AMB_REG_TP_OBS0       0x280

// MODE bits
#define AMB_MODE_TOPUP          (1u << 0)
#define AMB_MODE_PLAIN          (1u << 1)
#define AMB_MODE_DOUBLE_PULSE   (1u << 4)
#define AMB_MODE_STAGGER        (1u << 5)
#define AMB_MODE_STATIC_MASK    (1u << 8)
#define AMB_MODE_PATTERN_MASK   (1u << 9)
#define AMB_MODE_DUMP           (1u << 10)
#define AMB_MODE_STREAM_STORE   (1u << 11)
#define AMB_MODE_SIG_UNLOAD     (1u << 12)

// ----------------------------------------------------------------------------
// Tick information
// ----------------------------------------------------------------------------

// Fields of the info array filled by amb_model_next_tick, also readable one
// at a time with amb_model_tick_info.
enum amb_info_field {
  AMB_INFO_LOAD         = 0,  // load number, 0 to P (P is the final unload)
  AMB_INFO_PASS         = 1,  // 0, or 1 for the inner pass of a split load
  AMB_INFO_TICK         = 2,  // tick within the pass, 0 to L-1
  AMB_INFO_OBSERVE      = 3,  // this tick produces a slice (load > 0)
  AMB_INFO_INTERVAL_END = 4,  // this slice is the last one of an interval
  AMB_INFO_INTERVAL     = 5,  // interval the slice belongs to, -1 in load 0
  AMB_INFO_SEED         = 6,  // first tick: seed loaded before the load, or -1
  AMB_INFO_HELD         = 7,  // chains without shift enable in this tick
  AMB_INFO_WARMUP       = 8,  // first tick: warm-up ticks run before it
  AMB_INFO_FIRST        = 9,  // first tick of the load
  AMB_INFO_LAST         = 10, // last tick of the load
  AMB_INFO_FIELDS       = 11
};

// Return codes of amb_model_next_tick and amb_model_observe
#define AMB_OK               1
#define AMB_END              0
#define AMB_ERR_NO_SESSION  -1
#define AMB_ERR_NO_OBSERVE  -2
#define AMB_ERR_STREAM      -3
#define AMB_ERR_ARG         -4

// ----------------------------------------------------------------------------
// Build
// ----------------------------------------------------------------------------

// Returns a handle, or -1 when a parameter is out of range. Groups start at
// the default split floor(g*CHAINS/GROUPS). The model starts as after rst_ni
// with an all-zero store.
int  amb_model_new(int chains, int max_len, int prpg_w, int misr_w, int groups,
                   int channels, int seeds, int intervals, int store_words);
int  amb_model_set_group_first(int handle, int group, int first_chain);

// Test-point build parameters PHASES (1 to 8), TP_CTRL and TP_OBS (1 to 64).
// A new model has the block defaults 4, 16 and 16. Returns 0, or -1 when a
// value is out of range.
int  amb_model_set_tp_build(int handle, int phases, int tp_ctrl, int tp_obs);

// Build parameter PWR_LIMIT (1 to 255), 255 in a new model. Returns 0, or -1
// when the value is out of range.
int  amb_model_set_pwr_limit(int handle, int pwr_limit);
void amb_model_free(int handle);

// rst_ni: registers to reset values, shaper registers cleared, session
// dropped. The store keeps its contents.
void amb_model_reset(int handle);

// ----------------------------------------------------------------------------
// Configuration and store mirror
// ----------------------------------------------------------------------------

// Mirror of every accepted APB or TDR write to a programming register
// (0x080 to 0x2FF), data exactly as written. Returns 0, or -1 when the
// address holds no programming register.
int      amb_model_reg_write(int handle, int addr, uint32_t data);

// Programming register value as the block reads it back (reserved bits 0).
uint32_t amb_model_reg_read(int handle, int addr);

// Store mirror, one 64-bit word as two 32-bit lanes (lane 1 is bits 63:32).
void     amb_model_store_write(int handle, int word, uint32_t lo, uint32_t hi);
void     amb_model_store_write_lane(int handle, int word, int lane,
                                    uint32_t data);
uint32_t amb_model_store_read_lane(int handle, int word, int lane);

// Configuration check of section 3.5 on the current registers: -1 when the
// configuration is valid, else the code of the first failing check.
int amb_model_config_check(int handle);

// ----------------------------------------------------------------------------
// Session stepping
// ----------------------------------------------------------------------------

// Starts a session from the current registers and store. Returns 0, or -1
// when the configuration check fails (no session is started).
int amb_model_session_start(int handle);

// Produces the next shift tick: scan_in (value of scan_in_o for every chain
// during the tick), shift_en (chain_shift_en_o) and info (AMB_INFO_FIELDS
// ints, may be NULL). Top-up warm-up ticks are run inside the call and not
// returned. Returns AMB_OK, AMB_END when the session has no ticks left, or
// an AMB_ERR code. A tick with info[AMB_INFO_OBSERVE] set must be followed
// by amb_model_observe before the next call.
int amb_model_next_tick(int handle, uint32_t *scan_in, uint32_t *shift_en,
                        int *info);
int amb_model_tick_info(int handle, int field);

// Feeds scan_out_i sampled at the edge ending the last tick. The model
// applies the drop vector, updates the MISR and returns the channel
// compactor output of the slice in chan_out (CHANNELS bits, may be NULL).
// Returns AMB_OK for an absorbed slice, AMB_END when the tick was not
// observed, or an AMB_ERR code.
int amb_model_observe(int handle, const uint32_t *scan_out, uint32_t *chan_out);

// Observed slice after the drop vector, of the last amb_model_observe.
void amb_model_last_slice(int handle, uint32_t *slice);

// Session totals
int amb_model_patterns(int handle);     // P = INTERVAL_LENGTH * INTERVALS
int amb_model_total_ticks(int handle);  // ticks returned by next_tick
int amb_model_session_active(int handle);

// Test-point phase of pattern p (0 to P-1, P for the final unload, which
// keeps the phase of P-1) in the started session, from the phase table
// shadowed at the start. Top-up sessions use phase 0. Returns -1 when no
// session was started.
int      amb_model_tp_phase(int handle, int pattern);

// Word w (bits 32w+31 to 32w) of the control (kind 0) or observe (kind 1)
// enable mask that tp_ctrl_en_o or tp_obs_en_o carries for pattern p.
uint32_t amb_model_tp_enable(int handle, int kind, int pattern, int word);

// Internal state, for debug
void amb_model_ring_state(int handle, uint32_t *ring);
void amb_model_misr_state(int handle, uint32_t *misr);

// ----------------------------------------------------------------------------
// Intervals and signatures
// ----------------------------------------------------------------------------

int amb_model_intervals_done(int handle);

// Signature of interval k (MISR_W bits). Returns 0, or -1 if not yet done.
int amb_model_signature(int handle, int interval, uint32_t *signature);

// Golden compare against the store mirror: 1 match, 0 mismatch, -1 not done.
int amb_model_golden_match(int handle, int interval);

// First failing interval of the session, -1 when none.
int amb_model_fail_interval(int handle);

// Word index of a SIG_UNLOAD signature (CHANNELS bits, LSBs first).
uint32_t amb_model_sig_word(int handle, int interval, int index);
int      amb_model_sig_words(int handle);

// ----------------------------------------------------------------------------
// Top-up
// ----------------------------------------------------------------------------

// Channel words per load: WARMUP + L.
int amb_model_words_per_load(int handle);
int amb_model_warmup(int handle);

// Ring cell injected by channel ch with the programmed TOPUP CHANNELS, or -1.
int amb_model_inject_cell(int handle, int channel);

// Queues one channel word from the pins (bit ch for channel ch). Words are
// consumed in tick order, warm-up ticks included, and the queue is emptied
// by amb_model_session_start and amb_model_reset. Returns the queue depth.
int amb_model_chan_push(int handle, uint32_t word);
int amb_model_chan_consumed(int handle);

// GF(2) cube solver. A cube holds required scan_in values per (tick, chain)
// of one top-up load, tick 0 to L-1. Solving uses the current registers and
// gives WARMUP + L channel words, the last one 0. Free bits take whatever
// value the solver picks, so two models may give different words for one
// cube. Returns 1 when the cube is encoded, 0 when it is not, -1 on error.
void     amb_model_cube_clear(int handle);
int      amb_model_cube_set(int handle, int tick, int chain, int value);
int      amb_model_cube_solve(int handle);
uint32_t amb_model_cube_word(int handle, int index);

// ----------------------------------------------------------------------------
// Stand-alone functions
// ----------------------------------------------------------------------------

// Default polynomial mask of a width, 16 to 128. Returns 0, or -1.
int  amb_default_poly(int width, uint32_t *poly);

// One ring or MISR step: s'[i] = s[i+1] ^ (poly[i] & s[0]) ^ in[i], with
// s[width] = 0. in may be NULL.
void amb_ring_step(int width, const uint32_t *poly, uint32_t *state,
                   const uint32_t *in);
void amb_misr_step(int width, const uint32_t *poly, uint32_t *state,
                   const uint32_t *slice);

// Phase-shifter parameters T, m, M and SEP. Returns 0, or -1.
int  amb_ps_params(int prpg_w, int chains, int *taps, int *m, int *span,
                   int *sep);

// Top-up taps of section 9.2: tap span M, upper cells U, visible span V and
// upper stride S. Returns 0, or -1.
int  amb_topup_params(int prpg_w, int chains, int *span, int *upper,
                      int *visible, int *stride);
// Ring cell injected by channel ch when C = active channels are programmed,
// or -1 when ch is not active.
int  amb_injector_cell(int prpg_w, int chains, int active, int channel);
// Top-up data bit of a chain as a vector of ring cells. Returns 0, or -1.
int  amb_topup_vector(int prpg_w, int chains, int chain, uint32_t *vector);
// Taps of output j (ascending ring cells). Returns T, or -1.
int  amb_ps_taps(int prpg_w, int chains, int output, int *cells);
int  amb_ps_vector(int prpg_w, int chains, int output, uint32_t *vector);

// Compactor column of a chain for n outputs (n bits). Returns 0, or -1.
int  amb_compactor_column(int outputs, int chains, int chain, uint32_t *column);

// Smallest delay d in 1..window at which some phase-shifter output equals
// another delayed by d, with the given polynomial. Returns d, 0 when no pair
// is that close, -1 on error. first and second (may be NULL) receive the
// outputs of the pair, second(t) = first(t + d).
int  amb_ps_min_separation(int prpg_w, int chains, const uint32_t *poly,
                           int window, int *first, int *second);

// ----------------------------------------------------------------------------
// DPI-C imports
// ----------------------------------------------------------------------------

// amb_model_dpi.c wraps the model for SystemVerilog with vectors of the
// largest build, so one import list serves every build. Chain vectors are
// 1,024 bits, ring and MISR vectors 128 bits. Bits above the build widths
// are written as 0 and ignored on input.
//
//   import "DPI-C" function int amb_dpi_new(input int chains, input int max_len,
//     input int prpg_w, input int misr_w, input int groups, input int channels,
//     input int seeds, input int intervals, input int store_words);
//   import "DPI-C" function int amb_dpi_set_group_first(input int h,
//     input int group, input int first_chain);
//   import "DPI-C" function void amb_dpi_free(input int h);
//   import "DPI-C" function void amb_dpi_reset(input int h);
//   import "DPI-C" function int amb_dpi_reg_write(input int h, input int addr,
//     input int unsigned data);
//   import "DPI-C" function int unsigned amb_dpi_reg_read(input int h,
//     input int addr);
//   import "DPI-C" function void amb_dpi_store_write(input int h,
//     input int word, input int unsigned lo, input int unsigned hi);
//   import "DPI-C" function void amb_dpi_store_write_lane(input int h,
//     input int word, input int lane, input int unsigned data);
//   import "DPI-C" function int unsigned amb_dpi_store_read_lane(input int h,
//     input int word, input int lane);
//   import "DPI-C" function int amb_dpi_config_check(input int h);
//   import "DPI-C" function int amb_dpi_set_tp_build(input int h,
//     input int phases, input int tp_ctrl, input int tp_obs);
//   import "DPI-C" function int amb_dpi_session_start(input int h);
//   import "DPI-C" function int amb_dpi_tp_phase(input int h, input int pattern);
//   import "DPI-C" function int unsigned amb_dpi_tp_enable(input int h,
//     input int kind, input int pattern, input int word);
//   import "DPI-C" function int amb_dpi_next_tick(input int h,
//     output bit [1023:0] scan_in, output bit [1023:0] shift_en);
//   import "DPI-C" function int amb_dpi_tick_info(input int h,
//     input int field);
//   import "DPI-C" function int amb_dpi_observe(input int h,
//     input bit [1023:0] scan_out, output bit [15:0] chan_out);
//   import "DPI-C" function void amb_dpi_last_slice(input int h,
//     output bit [1023:0] slice);
//   import "DPI-C" function int amb_dpi_patterns(input int h);
//   import "DPI-C" function int amb_dpi_total_ticks(input int h);
//   import "DPI-C" function int amb_dpi_session_active(input int h);
//   import "DPI-C" function void amb_dpi_ring_state(input int h,
//     output bit [127:0] ring);
//   import "DPI-C" function void amb_dpi_misr_state(input int h,
//     output bit [127:0] misr);
//   import "DPI-C" function int amb_dpi_intervals_done(input int h);
//   import "DPI-C" function int amb_dpi_signature(input int h,
//     input int interval, output bit [127:0] signature);
//   import "DPI-C" function int amb_dpi_golden_match(input int h,
//     input int interval);
//   import "DPI-C" function int amb_dpi_fail_interval(input int h);
//   import "DPI-C" function int unsigned amb_dpi_sig_word(input int h,
//     input int interval, input int index);
//   import "DPI-C" function int amb_dpi_sig_words(input int h);
//   import "DPI-C" function int amb_dpi_words_per_load(input int h);
//   import "DPI-C" function int amb_dpi_warmup(input int h);
//   import "DPI-C" function int amb_dpi_inject_cell(input int h,
//     input int channel);
//   import "DPI-C" function int amb_dpi_chan_push(input int h,
//     input int unsigned word);
//   import "DPI-C" function int amb_dpi_chan_consumed(input int h);
//   import "DPI-C" function void amb_dpi_cube_clear(input int h);
//   import "DPI-C" function int amb_dpi_cube_set(input int h, input int tick,
//     input int chain, input int value);
//   import "DPI-C" function int amb_dpi_cube_solve(input int h);
//   import "DPI-C" function int unsigned amb_dpi_cube_word(input int h,
//     input int index);
//   import "DPI-C" function int amb_dpi_default_poly(input int width,
//     output bit [127:0] poly);
//   import "DPI-C" function int amb_dpi_ps_vector(input int prpg_w,
//     input int chains, input int output_index, output bit [127:0] vector);
//   import "DPI-C" function int amb_dpi_compactor_column(input int outputs,
//     input int chains, input int chain, output bit [127:0] column);

#ifdef __cplusplus
}
#endif

#endif
