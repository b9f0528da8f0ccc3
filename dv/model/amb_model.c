// ============================================================================
// amb_model.c : Amble-LBIST transaction-level reference model
// ============================================================================

#include "amb_model.h"

#include <stdlib.h>
#include <string.h>

// ----------------------------------------------------------------------------
// Default polynomials
// ----------------------------------------------------------------------------

// The rows are extracted from rtl/amb_poly_table.svh at build time, so the
// model and the RTL read one table.
static const struct poly_row {
  int         width;
  const char *hex;
} poly_rows[] = {
#include "amb_poly_table.h"
};

// ----------------------------------------------------------------------------
// Bit vectors
// ----------------------------------------------------------------------------

static inline int words_of(int bits) { return (bits + 31) / 32; }

static inline int vget(const uint32_t *v, int i) {
  return (int)((v[i >> 5] >> (i & 31)) & 1u);
}

static inline void vput(uint32_t *v, int i, int b) {
  if (b)
    v[i >> 5] |= 1u << (i & 31);
  else
    v[i >> 5] &= ~(1u << (i & 31));
}

static inline void vflip(uint32_t *v, int i) { v[i >> 5] ^= 1u << (i & 31); }

static void vclear(uint32_t *v, int bits) {
  memset(v, 0, sizeof(uint32_t) * (size_t)words_of(bits));
}

static void vtrim(uint32_t *v, int bits) {
  if (bits & 31) v[bits >> 5] &= (1u << (bits & 31)) - 1u;
}

static int vequal(const uint32_t *a, const uint32_t *b, int bits) {
  for (int i = 0; i < bits; i++)
    if (vget(a, i) != vget(b, i)) return 0;
  return 1;
}

// ----------------------------------------------------------------------------
// Ring and MISR step
// ----------------------------------------------------------------------------

void amb_ring_step(int width, const uint32_t *poly, uint32_t *state,
                   const uint32_t *in) {
  int      words    = words_of(width);
  uint32_t feedback = state[0] & 1u;

  vtrim(state, width);
  for (int w = 0; w < words; w++) {
    uint32_t above = (w + 1 < words) ? state[w + 1] : 0u;
    state[w] = (state[w] >> 1) | (above << 31);
  }
  for (int w = 0; w < words; w++) {
    if (feedback) state[w] ^= poly[w];
    if (in) state[w] ^= in[w];
  }
  vtrim(state, width);
}

void amb_misr_step(int width, const uint32_t *poly, uint32_t *state,
                   const uint32_t *slice) {
  amb_ring_step(width, poly, state, slice);
}

int amb_default_poly(int width, uint32_t *poly) {
  int rows = (int)(sizeof(poly_rows) / sizeof(poly_rows[0]));

  for (int r = 0; r < rows; r++) {
    if (poly_rows[r].width != width) continue;
    const char *hex    = poly_rows[r].hex;
    int         digits = (int)strlen(hex);
    vclear(poly, width);
    for (int d = 0; d < digits; d++) {
      char c      = hex[digits - 1 - d];
      int  nibble = (c >= '0' && c <= '9')   ? c - '0'
                    : (c >= 'a' && c <= 'f') ? c - 'a' + 10
                    : (c >= 'A' && c <= 'F') ? c - 'A' + 10
                                             : 0;
      for (int b = 0; b < 4; b++) {
        int bit = 4 * d + b;
        if (bit < width && ((nibble >> b) & 1)) vput(poly, bit, 1);
      }
    }
    return 0;
  }
  return -1;
}

// ----------------------------------------------------------------------------
// Phase shifter
// ----------------------------------------------------------------------------

static uint64_t binomial(int n, int k) {
  if (k < 0 || n < k) return 0;
  uint64_t result = 1;
  for (int i = 1; i <= k; i++) result = result * (uint64_t)(n - k + i) / (uint64_t)i;
  return result;
}

int amb_ps_params(int prpg_w, int chains, int *taps, int *m, int *span,
                  int *sep) {
  if (prpg_w < 16 || prpg_w > AMB_MAX_PRPG_W || chains < 1 ||
      chains > AMB_MAX_CHAINS)
    return -1;

  uint64_t outputs = 2u * (uint64_t)chains;
  int      t       = 0;
  for (int candidate = 3; candidate <= 7; candidate += 2) {
    if (binomial(prpg_w - 8, candidate - 1) >= outputs) {
      t = candidate;
      break;
    }
  }
  if (t == 0) return -1;

  int smallest = t - 1;
  while (binomial(smallest, t - 1) < outputs) smallest++;

  if (taps) *taps = t;
  if (m) *m = smallest;
  if (span) *span = smallest + 7;
  if (sep) *sep = prpg_w - 1 - (smallest + 7);
  return 0;
}

static int gcd(int a, int b) {
  while (b) {
    int t = a % b;
    a     = b;
    b     = t;
  }
  return a;
}

int amb_topup_params(int prpg_w, int chains, int *span, int *upper, int *visible,
                     int *stride) {
  int big_m;
  if (amb_ps_params(prpg_w, chains, NULL, NULL, &big_m, NULL) != 0) return -1;
  int u = prpg_w - 1 - big_m;
  if (u > chains) u = chains;
  if (u > big_m + 1) u = big_m + 1;
  if (u < 0) return -1;
  int s = 1;
  for (int q = u / 2; q >= 1; q--)
    if (gcd(q, u) == 1) {
      s = q;
      break;
    }
  if (span) *span = big_m;
  if (upper) *upper = u;
  if (visible) *visible = big_m + 1 + u;
  if (stride) *stride = s;
  return 0;
}

int amb_injector_cell(int prpg_w, int chains, int active, int channel) {
  int visible;
  if (amb_topup_params(prpg_w, chains, NULL, NULL, &visible, NULL) != 0) return -1;
  if (active < 1 || active > prpg_w - 16 || active > AMB_MAX_CHANNELS) return -1;
  if (channel < 0 || channel >= active) return -1;
  return visible - 1 - channel * visible / active;
}

int amb_topup_vector(int prpg_w, int chains, int chain, uint32_t *vector) {
  int span, upper, stride;
  if (amb_topup_params(prpg_w, chains, &span, &upper, NULL, &stride) != 0) return -1;
  if (chain < 0 || chain >= chains) return -1;
  uint32_t part[AMB_WIDE_WORDS];
  int      outputs[3] = {2 * chain, 2 * chain + 1, 2 * ((chain + 1) % chains) + 1};
  vclear(vector, prpg_w);
  for (int o = 0; o < 3; o++) {
    amb_ps_vector(prpg_w, chains, outputs[o], part);
    for (int w = 0; w < words_of(prpg_w); w++) vector[w] ^= part[w];
  }

  // no upper term without upper cells, one when both would be the same cell
  if (upper >= 1) vflip(vector, span + 1 + chain % upper);
  if (upper >= 2) vflip(vector, span + 1 + (chain + stride) % upper);
  return 0;
}

// Offsets o1 < ... < o(k) of colex rank `rank`, rank = sum C(o_i - 1, i).
static void colex_unrank(uint64_t rank, int k, int *offsets) {
  for (int i = k; i >= 1; i--) {
    int a = i - 1;
    while (binomial(a + 1, i) <= rank) a++;
    rank -= binomial(a, i);
    offsets[i - 1] = a + 1;
  }
}

static int output_class(int chains, int output) {
  int chain = output / 2;
  int quads = 4 * (chains / 4);
  if ((output & 1) == 0) return 7;
  return (chain < quads) ? chain % 4 : 4 + chain - quads;
}

int amb_ps_taps(int prpg_w, int chains, int output, int *cells) {
  int t, m, span;
  if (amb_ps_params(prpg_w, chains, &t, &m, &span, NULL) != 0) return -1;
  if (output < 0 || output >= 2 * chains) return -1;

  int offsets[6];
  colex_unrank((uint64_t)output, t - 1, offsets);

  int top_offset = offsets[t - 2];
  int cls        = output_class(chains, output);
  int slots      = (span - cls - top_offset) / 8 + 1;
  int top        = span - cls - 8 * ((output / 2) % slots);
  int base       = top - top_offset;

  cells[0] = base;
  for (int i = 0; i < t - 1; i++) cells[i + 1] = base + offsets[i];
  return t;
}

int amb_ps_vector(int prpg_w, int chains, int output, uint32_t *vector) {
  int cells[7];
  int t = amb_ps_taps(prpg_w, chains, output, cells);
  if (t < 0) return -1;
  vclear(vector, prpg_w);
  for (int i = 0; i < t; i++) vflip(vector, cells[i]);
  return 0;
}

// ----------------------------------------------------------------------------
// Channel separation
// ----------------------------------------------------------------------------

// A phase-shifter output is a linear functional f of the ring state. The
// same output one tick later is the functional f*A, which for this ring is
// (f << 1) with bit 0 set to parity(f & POLY). Two outputs are separated by
// d when one functional advanced d times equals the other.

typedef struct {
  uint64_t lo, hi;
} func_t;

static func_t func_advance(func_t f, func_t poly, int width) {
  int    fb = __builtin_parityll((f.lo & poly.lo) ^ (f.hi & poly.hi));
  func_t r;
  r.hi = (f.hi << 1) | (f.lo >> 63);
  r.lo = (f.lo << 1) | (uint64_t)fb;
  if (width < 64) {
    r.lo &= (1ull << width) - 1ull;
    r.hi = 0;
  } else if (width < 128) {
    r.hi &= (width == 64) ? 0ull : (1ull << (width - 64)) - 1ull;
  }
  return r;
}

static uint64_t func_hash(func_t f) {
  uint64_t h = f.lo * 0x9E3779B97F4A7C15ull ^ (f.hi + 0x632BE59BD9B4E019ull);
  h ^= h >> 29;
  h *= 0xBF58476D1CE4E5B9ull;
  return h ^ (h >> 32);
}

static func_t func_of(const uint32_t *v) {
  func_t f;
  f.lo = (uint64_t)v[0] | ((uint64_t)v[1] << 32);
  f.hi = (uint64_t)v[2] | ((uint64_t)v[3] << 32);
  return f;
}

static inline int func_parity(func_t a, func_t b) {
  return __builtin_parityll((a.lo & b.lo) ^ (a.hi & b.hi));
}

static inline func_t func_xor(func_t a, func_t b) {
  func_t r = {a.lo ^ b.lo, a.hi ^ b.hi};
  return r;
}

static inline func_t func_cell(int i) {
  func_t r = {i < 64 ? 1ull << i : 0, i >= 64 ? 1ull << (i - 64) : 0};
  return r;
}

int amb_ps_min_separation(int prpg_w, int chains, const uint32_t *poly,
                          int window, int *first, int *second) {
  if (amb_ps_params(prpg_w, chains, NULL, NULL, NULL, NULL) != 0 || window < 1)
    return -1;

  int     outputs = 2 * chains;
  int     size    = 1;
  while (size < 4 * outputs) size <<= 1;
  func_t *funcs = (func_t *)calloc((size_t)outputs, sizeof(func_t));
  int    *table = (int    *)malloc(sizeof(int) * (size_t)size);
  if (!funcs || !table) {
    free(funcs);
    free(table);
    return -1;
  }
  for (int i = 0; i < size; i++) table[i] = -1;

  uint32_t word[AMB_WIDE_WORDS] = {0};
  uint32_t mask[AMB_WIDE_WORDS] = {0};
  memcpy(mask, poly, sizeof(uint32_t) * (size_t)words_of(prpg_w));
  vtrim(mask, prpg_w);
  func_t poly_func = func_of(mask);

  for (int j = 0; j < outputs; j++) {
    memset(word, 0, sizeof(word));
    amb_ps_vector(prpg_w, chains, j, word);
    funcs[j]      = func_of(word);
    uint64_t slot = func_hash(funcs[j]) & (uint64_t)(size - 1);
    while (table[slot] >= 0) slot = (slot + 1) & (uint64_t)(size - 1);
    table[slot] = j;
  }

  int best = 0;
  for (int j = 0; j < outputs; j++) {
    func_t f = funcs[j];
    for (int d = 1; d <= window && (best == 0 || d < best); d++) {
      f             = func_advance(f, poly_func, prpg_w);
      uint64_t slot = func_hash(f) & (uint64_t)(size - 1);
      while (table[slot] >= 0) {
        int i = table[slot];
        if (i != j && funcs[i].lo == f.lo && funcs[i].hi == f.hi) {
          best = d;
          if (first) *first = j;
          if (second) *second = i;
          break;
        }
        slot = (slot + 1) & (uint64_t)(size - 1);
      }
    }
  }

  free(funcs);
  free(table);
  return best;
}

// ----------------------------------------------------------------------------
// Space compactor columns
// ----------------------------------------------------------------------------

typedef struct {
  uint32_t w[AMB_WIDE_WORDS];
} column_t;

static column_t set_rotation(const int *bits, int count, int n, int r) {
  column_t c;
  memset(&c, 0, sizeof(c));
  for (int i = 0; i < count; i++) vflip(c.w, (bits[i] + r) % n);
  return c;
}

static int column_compare(const column_t *a, const column_t *b) {
  for (int w = AMB_WIDE_WORDS - 1; w >= 0; w--) {
    if (a->w[w] != b->w[w]) return (a->w[w] < b->w[w]) ? -1 : 1;
  }
  return 0;
}

// Fills list[0..need-1] with the column list for n outputs. Returns the
// number of entries made (the list ends at 2^(n-1) entries).
static int column_list(int n, int need, column_t *list) {
  int count = 0;
  int bits[AMB_MAX_MISR_W];

  for (int weight = 3;; weight += 2) {
    if (weight > n) weight = 1;
    int others = weight - 1;

    // sets holding bit 0, in increasing numeric value (colex on the others)
    bits[0] = 0;
    for (int i = 0; i < others; i++) bits[i + 1] = i + 1;
    int more = (others <= n - 1);
    while (more) {
      column_t set     = set_rotation(bits, weight, n, 0);
      int      minimal = 1;
      for (int r = 1; r < n && minimal; r++) {
        column_t rotated = set_rotation(bits, weight, n, r);
        if (column_compare(&rotated, &set) < 0) minimal = 0;
      }
      if (minimal) {
        for (int r = 0; r < n; r++) {
          column_t rotated = set_rotation(bits, weight, n, r);
          if (r > 0 && column_compare(&rotated, &set) == 0) break;
          list[count++] = rotated;
          if (count == need) return count;
        }
      }

      // next combination of the other bits in 1..n-1
      more = 0;
      for (int i = 1; i <= others; i++) {
        int limit = (i < others) ? bits[i + 1] : n;
        if (bits[i] + 1 < limit) {
          bits[i]++;
          for (int j = 1; j < i; j++) bits[j] = j;
          more = 1;
          break;
        }
      }
    }
    if (weight == 1) return count;
  }
}

static int column_table(int n, int chains, column_t *columns) {
  if (n < 1 || n > AMB_MAX_MISR_W || chains < 1 || chains > AMB_MAX_CHAINS)
    return -1;

  int list_size = (n - 1 >= 30) ? AMB_MAX_CHAINS : (1 << (n - 1));
  int repeat    = list_size < chains;
  int need      = repeat ? list_size : chains;

  column_t *list = (column_t *)calloc((size_t)need, sizeof(column_t));
  if (!list) return -1;
  if (column_list(n, need, list) != need) {
    free(list);
    return -1;
  }
  for (int c = 0; c < chains; c++) columns[c] = list[repeat ? c % list_size : c];
  free(list);
  return 0;
}

int amb_compactor_column(int outputs, int chains, int chain, uint32_t *column) {
  if (chain < 0 || chain >= chains) return -1;
  column_t *columns = (column_t *)calloc((size_t)chains, sizeof(column_t));
  if (!columns || column_table(outputs, chains, columns) != 0) {
    free(columns);
    return -1;
  }
  memcpy(column, columns[chain].w, sizeof(uint32_t) * (size_t)words_of(outputs));
  free(columns);
  return 0;
}

// ----------------------------------------------------------------------------
// Model state
// ----------------------------------------------------------------------------

enum reg_index {
  R_MODE,
  R_LENGTH,
  R_CAPTURE,
  R_SHAPE,
  R_HOLD,
  R_PATTERNS,
  R_RESEED,
  R_TOPUP,
  R_TIMEOUT0,
  R_TIMEOUT1,
  R_WATCHDOG,
  R_SEED_BASE,
  R_GOLD_BASE,
  R_DUMP_BASE,
  R_SMASK_BASE,
  R_PMASK_BASE,
  R_PMASK_COUNT,
  R_STREAM_BASE,
  R_STREAM_WORDS,
  R_POLY0,
  R_POLY1,
  R_POLY2,
  R_POLY3,
  R_TP_PHASES,
  R_POWER,
  R_TP_START0,
  R_TP_CTRL0 = R_TP_START0 + AMB_MAX_PHASES,
  R_TP_OBS0  = R_TP_CTRL0 + 2 * AMB_MAX_PHASES,
  R_COUNT    = R_TP_OBS0 + 2 * AMB_MAX_PHASES
};

static const struct reg_def {
  int      addr;
  uint32_t mask;
} reg_defs[R_COUNT] = {
    {AMB_REG_MODE, 0x00001F7Fu},       {AMB_REG_LENGTH, 0x00001FFFu},
    {AMB_REG_CAPTURE, 0x00000FFFu},    {AMB_REG_SHAPE, 0x00FFFFFFu},
    {AMB_REG_HOLD, 0x07FF07FFu},       {AMB_REG_PATTERNS, 0x01FFFFFFu},
    {AMB_REG_RESEED, 0x01FFFFFFu},     {AMB_REG_TOPUP, 0x0000001Fu},
    {AMB_REG_TIMEOUT0, 0xFFFFFFFFu},   {AMB_REG_TIMEOUT1, 0x0000FFFFu},
    {AMB_REG_WATCHDOG, 0xFFFFFFFFu},   {AMB_REG_SEED_BASE, 0x00000FFFu},
    {AMB_REG_GOLD_BASE, 0x00000FFFu},  {AMB_REG_DUMP_BASE, 0x00000FFFu},
    {AMB_REG_SMASK_BASE, 0x00000FFFu}, {AMB_REG_PMASK_BASE, 0x00000FFFu},
    {AMB_REG_PMASK_COUNT, 0x00000FFFu}, {AMB_REG_STREAM_BASE, 0x00000FFFu},
    {AMB_REG_STREAM_WORDS, 0x00000FFFu}, {AMB_REG_POLY0, 0xFFFFFFFFu},
    {AMB_REG_POLY0 + 4, 0xFFFFFFFFu},  {AMB_REG_POLY0 + 8, 0xFFFFFFFFu},
    {AMB_REG_POLY0 + 12, 0xFFFFFFFFu}, {AMB_REG_TP_PHASES, 0x0000000Fu},
    {AMB_REG_POWER, 0x000000FFu},
    {AMB_REG_TP_START0, 0x00FFFFFFu},        {AMB_REG_TP_START0 + 4, 0x00FFFFFFu},
    {AMB_REG_TP_START0 + 8, 0x00FFFFFFu},    {AMB_REG_TP_START0 + 12, 0x00FFFFFFu},
    {AMB_REG_TP_START0 + 16, 0x00FFFFFFu},   {AMB_REG_TP_START0 + 20, 0x00FFFFFFu},
    {AMB_REG_TP_START0 + 24, 0x00FFFFFFu},   {AMB_REG_TP_START0 + 28, 0x00FFFFFFu},
    {AMB_REG_TP_CTRL0, 0xFFFFFFFFu},         {AMB_REG_TP_CTRL0 + 4, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 8, 0xFFFFFFFFu},     {AMB_REG_TP_CTRL0 + 12, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 16, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 20, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 24, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 28, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 32, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 36, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 40, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 44, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 48, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 52, 0xFFFFFFFFu},
    {AMB_REG_TP_CTRL0 + 56, 0xFFFFFFFFu},    {AMB_REG_TP_CTRL0 + 60, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0, 0xFFFFFFFFu},          {AMB_REG_TP_OBS0 + 4, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 8, 0xFFFFFFFFu},      {AMB_REG_TP_OBS0 + 12, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 16, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 20, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 24, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 28, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 32, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 36, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 40, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 44, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 48, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 52, 0xFFFFFFFFu},
    {AMB_REG_TP_OBS0 + 56, 0xFFFFFFFFu},     {AMB_REG_TP_OBS0 + 60, 0xFFFFFFFFu},
};

typedef struct {
  int     tick;
  int     chain;
  uint8_t value;
} care_t;

typedef struct {
  // build
  int chains, max_len, prpg_w, misr_w, groups, channels;
  int seeds, intervals, store_words;
  int group_first[AMB_MAX_GROUPS];
  int seed_words, sig_words, mask_words;
  int tp_phases, tp_ctrl, tp_obs;
  int pwr_limit;

  // fixed structure
  int      ps_taps;
  int      taps[2 * AMB_MAX_CHAINS][7];
  int      topup_span, topup_upper, topup_visible, topup_stride;
  int      inject_cell[AMB_MAX_CHANNELS + 1][AMB_MAX_CHANNELS];
  func_t   inject_vec[AMB_MAX_CHANNELS + 1][AMB_MAX_CHANNELS];
  func_t   topup_vec[AMB_MAX_CHAINS];
  column_t misr_col[AMB_MAX_CHAINS];
  uint32_t chan_col[AMB_MAX_CHAINS];
  uint32_t misr_poly[AMB_WIDE_WORDS];
  uint32_t reset_poly[AMB_WIDE_WORDS];

  // registers and store
  uint32_t reg[R_COUNT];
  uint64_t store[AMB_MAX_STORE];

  // scan-in registers, kept between sessions
  uint8_t si[AMB_MAX_CHAINS];

  // session configuration
  int      active;
  int      topup, plain;
  int      length, interval_length, interval_count, patterns;
  int      reseed_period, seed_count;
  int      hold, stride;
  int      active_channels, warmup;
  int      static_enable, pattern_enable, dump_enable, stream_store;
  uint32_t poly[AMB_WIDE_WORDS];
  uint8_t  k_of[AMB_MAX_CHAINS];
  uint8_t  static_mask[AMB_MAX_CHAINS];
  int      tp_count;
  int      tp_start[AMB_MAX_PHASES];
  uint32_t tp_mask[2][AMB_MAX_PHASES][2];

  // session position
  int     load, pass, tick, passes;
  int     load_begun, warm_done, force;
  int     seed_loaded;
  int     pmask_next;
  uint8_t set[AMB_MAX_CHAINS];
  uint8_t mask[AMB_MAX_CHAINS];
  uint8_t held[AMB_MAX_CHAINS];
  uint8_t shift_en[AMB_MAX_CHAINS];

  // generator and MISR
  uint32_t ring[AMB_WIDE_WORDS];
  uint32_t misr[AMB_WIDE_WORDS];

  // last tick
  int      info[AMB_INFO_FIELDS];
  int      pending_observe;
  uint32_t slice[AMB_CHAIN_WORDS];

  // intervals
  int      done_intervals;
  int      fail_interval;
  uint32_t signature[AMB_MAX_INTERVALS][AMB_WIDE_WORDS];
  int8_t   match[AMB_MAX_INTERVALS];

  // channel words
  uint32_t *queue;
  int       queue_size, queue_head, queue_count;
  int       consumed;
  int       stream_word, stream_sub;

  // cube
  care_t *cube;
  int     cube_count, cube_size;
  uint32_t *cube_words;
  struct space *kept;
  int           kept_size;
} model_t;

static model_t *models[AMB_MAX_MODELS];

// Top-up warm-up ticks for C active channels
static int topup_warmup(const model_t *m, int channels) {
  return (m->topup_visible + channels - 1) / channels;
}

static model_t *get(int handle) {
  if (handle < 0 || handle >= AMB_MAX_MODELS) return NULL;
  return models[handle];
}

static int group_of(const model_t *m, int chain) {
  int g = 0;
  while (g + 1 < m->groups && m->group_first[g + 1] <= chain) g++;
  return g;
}

static uint32_t field(uint32_t value, int high, int low) {
  return (value >> low) & ((high - low == 31) ? 0xFFFFFFFFu : ((1u << (high - low + 1)) - 1u));
}

// ----------------------------------------------------------------------------
// Build
// ----------------------------------------------------------------------------

static void reset_registers(model_t *m) {
  memset(m->reg, 0, sizeof(m->reg));
  m->reg[R_MODE]     = ((1u << m->groups) - 1u) << 16;
  m->reg[R_LENGTH]   = 16;
  m->reg[R_CAPTURE]  = 0x112;
  m->reg[R_SHAPE]    = 0x249249u & ((1u << (3 * m->groups)) - 1u);
  m->reg[R_HOLD]     = 0x00010000u;
  m->reg[R_PATTERNS] = 0x00010001u;
  m->reg[R_RESEED]   = 0x00010000u;
  m->reg[R_TOPUP]    = 1;
  m->reg[R_TIMEOUT0] = 0x01000100u;
  m->reg[R_TIMEOUT1] = 0x0100;
  for (int w = 0; w < 4; w++) m->reg[R_POLY0 + w] = m->reset_poly[w];
  m->reg[R_TP_PHASES] = 1;
  m->reg[R_POWER]     = 1;
}

// Bits of one 32-bit word of a mask that holds `bits` bits
static uint32_t word_mask(int bits, int word) {
  int low = 32 * word;
  if (bits <= low) return 0;
  if (bits >= low + 32) return 0xFFFFFFFFu;
  return (1u << (bits - low)) - 1u;
}

static uint32_t reg_mask(const model_t *m, int index) {
  uint32_t mask = reg_defs[index].mask;
  if (index == R_MODE) mask |= ((1u << m->groups) - 1u) << 16;
  if (index == R_SHAPE) mask = (1u << (3 * m->groups)) - 1u;
  if (index >= R_TP_START0 && index < R_TP_CTRL0 && index - R_TP_START0 >= m->tp_phases) mask = 0;
  if (index >= R_TP_CTRL0) {
    int kind  = index >= R_TP_OBS0;
    int entry = index - (kind ? R_TP_OBS0 : R_TP_CTRL0);
    mask = entry / 2 >= m->tp_phases ? 0 : word_mask(kind ? m->tp_obs : m->tp_ctrl, entry % 2);
  }
  if (index >= R_POLY0 && index <= R_POLY3) {
    int low = 32 * (index - R_POLY0);
    if (m->prpg_w <= low)
      mask = 0;
    else if (m->prpg_w < low + 32)
      mask = (1u << (m->prpg_w - low)) - 1u;
  }
  return mask;
}

int amb_model_new(int chains, int max_len, int prpg_w, int misr_w, int groups,
                  int channels, int seeds, int intervals, int store_words) {
  if (chains < 1 || chains > AMB_MAX_CHAINS || max_len < 16 ||
      max_len > AMB_MAX_LEN || prpg_w < 16 || prpg_w > AMB_MAX_PRPG_W ||
      misr_w < 16 || misr_w > AMB_MAX_MISR_W || groups < 1 ||
      groups > AMB_MAX_GROUPS || groups > chains || channels < 1 ||
      channels > AMB_MAX_CHANNELS || seeds < 1 || seeds > AMB_MAX_SEEDS ||
      intervals < 1 || intervals > AMB_MAX_INTERVALS || store_words < 1 ||
      store_words > AMB_MAX_STORE)
    return -1;

  int handle = 0;
  while (handle < AMB_MAX_MODELS && models[handle]) handle++;
  if (handle == AMB_MAX_MODELS) return -1;

  model_t *m = (model_t *)calloc(1, sizeof(model_t));
  if (!m) return -1;

  m->chains      = chains;
  m->max_len     = max_len;
  m->prpg_w      = prpg_w;
  m->misr_w      = misr_w;
  m->groups      = groups;
  m->channels    = channels;
  m->seeds       = seeds;
  m->intervals   = intervals;
  m->store_words = store_words;
  m->seed_words  = (prpg_w + 63) / 64;
  m->sig_words   = (misr_w + 63) / 64;
  m->mask_words  = (chains + 63) / 64;
  m->tp_phases   = 4;
  m->tp_ctrl     = 16;
  m->tp_obs      = 16;
  m->pwr_limit   = 255;
  for (int g = 0; g < groups; g++) m->group_first[g] = g * chains / groups;

  // phase shifter, compactors, polynomials
  int ok = amb_ps_params(prpg_w, chains, &m->ps_taps, NULL, NULL, NULL) == 0;
  for (int j = 0; ok && j < 2 * chains; j++)
    ok = amb_ps_taps(prpg_w, chains, j, m->taps[j]) == m->ps_taps;
  ok = ok && amb_topup_params(prpg_w, chains, &m->topup_span, &m->topup_upper,
                              &m->topup_visible, &m->topup_stride) == 0;
  // injector cells of every active channel count the build allows
  for (int active = 0; active <= AMB_MAX_CHANNELS; active++)
    for (int ch = 0; ch < AMB_MAX_CHANNELS; ch++) {
      int usable               = active <= channels && active <= prpg_w - 16;
      m->inject_cell[active][ch] = usable ? amb_injector_cell(prpg_w, chains, active, ch) : -1;
      if (m->inject_cell[active][ch] >= 0)
        m->inject_vec[active][ch] = func_cell(m->inject_cell[active][ch]);
    }
  for (int c = 0; ok && c < chains; c++) {
    uint32_t vector[AMB_WIDE_WORDS] = {0};
    ok = amb_topup_vector(prpg_w, chains, c, vector) == 0;
    m->topup_vec[c] = func_of(vector);
  }
  ok = ok && column_table(misr_w, chains, m->misr_col) == 0;
  column_t *chan = (column_t *)calloc((size_t)chains, sizeof(column_t));
  ok = ok && chan && column_table(channels, chains, chan) == 0;
  for (int c = 0; ok && c < chains; c++) m->chan_col[c] = chan[c].w[0];
  free(chan);
  ok = ok && amb_default_poly(misr_w, m->misr_poly) == 0;
  ok = ok && amb_default_poly(prpg_w, m->reset_poly) == 0;

  m->queue_size = 1024;
  m->queue      = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)m->queue_size);
  m->cube_size  = 256;
  m->cube       = (care_t *)malloc(sizeof(care_t) * (size_t)m->cube_size);
  m->cube_words = (uint32_t *)calloc((size_t)AMB_MAX_WORDS, sizeof(uint32_t));
  if (!ok || !m->queue || !m->cube || !m->cube_words) {
    free(m->queue);
    free(m->cube);
    free(m->cube_words);
    free(m);
    return -1;
  }

  models[handle] = m;
  amb_model_reset(handle);
  return handle;
}

int amb_model_set_group_first(int handle, int group, int first_chain) {
  model_t *m = get(handle);
  if (!m || group < 0 || group >= m->groups) return -1;
  if (group == 0 && first_chain != 0) return -1;
  if (first_chain < 0 || first_chain >= m->chains) return -1;
  m->group_first[group] = first_chain;
  return 0;
}

int amb_model_set_tp_build(int handle, int phases, int tp_ctrl, int tp_obs) {
  model_t *m = get(handle);
  if (!m || phases < 1 || phases > AMB_MAX_PHASES || tp_ctrl < 1 || tp_ctrl > AMB_MAX_TP ||
      tp_obs < 1 || tp_obs > AMB_MAX_TP)
    return -1;
  m->tp_phases = phases;
  m->tp_ctrl   = tp_ctrl;
  m->tp_obs    = tp_obs;
  for (int i = R_TP_START0; i < R_COUNT; i++) m->reg[i] &= reg_mask(m, i);
  return 0;
}

int amb_model_set_pwr_limit(int handle, int pwr_limit) {
  model_t *m = get(handle);
  if (!m || pwr_limit < 1 || pwr_limit > 255) return -1;
  m->pwr_limit = pwr_limit;
  return 0;
}

void amb_model_free(int handle) {
  model_t *m = get(handle);
  if (!m) return;
  free(m->queue);
  free(m->cube);
  free(m->cube_words);
  free(m->kept);
  free(m);
  models[handle] = NULL;
}

void amb_model_reset(int handle) {
  model_t *m = get(handle);
  if (!m) return;
  reset_registers(m);
  memset(m->si, 0, sizeof(m->si));
  m->active          = 0;
  m->pending_observe = 0;
  m->queue_count     = 0;
  m->queue_head      = 0;
  for (int f = 0; f < AMB_INFO_FIELDS; f++) m->info[f] = 0;
}

// ----------------------------------------------------------------------------
// Registers and store
// ----------------------------------------------------------------------------

static int reg_index_of(int addr) {
  addr &= ~3;
  for (int i = 0; i < R_COUNT; i++)
    if (reg_defs[i].addr == addr) return i;
  return -1;
}

int amb_model_reg_write(int handle, int addr, uint32_t data) {
  model_t *m     = get(handle);
  int      index = reg_index_of(addr);
  if (!m || index < 0) return -1;
  m->reg[index] = data & reg_mask(m, index);
  return 0;
}

uint32_t amb_model_reg_read(int handle, int addr) {
  model_t *m     = get(handle);
  int      index = reg_index_of(addr);
  if (!m || index < 0) return 0;
  return m->reg[index];
}

void amb_model_store_write(int handle, int word, uint32_t lo, uint32_t hi) {
  model_t *m = get(handle);
  if (!m || word < 0 || word >= m->store_words) return;
  m->store[word] = ((uint64_t)hi << 32) | lo;
}

void amb_model_store_write_lane(int handle, int word, int lane, uint32_t data) {
  model_t *m = get(handle);
  if (!m || word < 0 || word >= m->store_words) return;
  if (lane)
    m->store[word] = (m->store[word] & 0xFFFFFFFFull) | ((uint64_t)data << 32);
  else
    m->store[word] = (m->store[word] & ~0xFFFFFFFFull) | data;
}

uint32_t amb_model_store_read_lane(int handle, int word, int lane) {
  model_t *m = get(handle);
  if (!m || word < 0 || word >= m->store_words) return 0;
  return (uint32_t)(m->store[word] >> (lane ? 32 : 0));
}

// Reads `bits` bits from consecutive store words starting at `word`.
static void store_bits(const model_t *m, int word, int bits, uint32_t *out) {
  vclear(out, bits);
  for (int i = 0; i < bits; i++) {
    int address = word + i / 64;
    if (address < m->store_words && ((m->store[address] >> (i % 64)) & 1u))
      vput(out, i, 1);
  }
}

static void store_put_bits(model_t *m, int word, int bits, const uint32_t *in) {
  int words = (bits + 63) / 64;
  for (int w = 0; w < words && word + w < m->store_words; w++) {
    uint64_t value = 0;
    for (int b = 0; b < 64 && 64 * w + b < bits; b++)
      if (vget(in, 64 * w + b)) value |= 1ull << b;
    m->store[word + w] = value;
  }
}

// ----------------------------------------------------------------------------
// Configuration check
// ----------------------------------------------------------------------------

int amb_model_config_check(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;

  uint32_t mode       = m->reg[R_MODE];
  int      topup      = mode & AMB_MODE_TOPUP;
  int      length     = (int)field(m->reg[R_LENGTH], 12, 0);
  int      hold       = (int)field(m->reg[R_HOLD], 10, 0);
  int      stride     = (int)field(m->reg[R_HOLD], 26, 16);
  int      ilength    = (int)field(m->reg[R_PATTERNS], 15, 0);
  int      icount     = (int)field(m->reg[R_PATTERNS], 24, 16);
  int      seed_count = (int)field(m->reg[R_RESEED], 24, 16);
  int      channels   = (int)field(m->reg[R_TOPUP], 4, 0);
  int      settle     = (int)field(m->reg[R_CAPTURE], 3, 0);
  uint32_t enables    = field(mode, 23, 16) & ((1u << m->groups) - 1u);
  int      words      = m->store_words;

  int k_ok = 1;
  for (int g = 0; g < m->groups; g++)
    if (field(m->reg[R_SHAPE], 3 * g + 2, 3 * g) > 4) k_ok = 0;

  int top_bit     = m->prpg_w - 1;
  int channel_max = m->channels < m->prpg_w - 16 ? m->channels : m->prpg_w - 16;

  int base_seed   = (int)m->reg[R_SEED_BASE];
  int base_gold   = (int)m->reg[R_GOLD_BASE];
  int base_dump   = (int)m->reg[R_DUMP_BASE];
  int base_smask  = (int)m->reg[R_SMASK_BASE];
  int base_pmask  = (int)m->reg[R_PMASK_BASE];
  int pmask_count = (int)m->reg[R_PMASK_COUNT];
  int base_stream = (int)m->reg[R_STREAM_BASE];
  int stream_len  = (int)m->reg[R_STREAM_WORDS];

  if (length < 16 || length > m->max_len) return 0;
  if (hold > m->chains / 2) return 1;
  if (hold > 0 && (stride < 1 || stride > m->chains - 1)) return 2;
  if (!k_ok) return 3;
  if (ilength < 1) return 4;
  if (icount < 1 || icount > m->intervals) return 5;
  if (seed_count < 1 || seed_count > m->seeds) return 6;
  if (base_seed + seed_count * m->seed_words > words) return 7;
  if (base_gold + icount * m->sig_words > words) return 8;
  if ((mode & AMB_MODE_DUMP) && base_dump + icount * m->sig_words > words) return 9;
  if ((mode & AMB_MODE_STATIC_MASK) && base_smask + m->mask_words > words) return 10;
  if ((mode & AMB_MODE_PATTERN_MASK) &&
      base_pmask + pmask_count * (m->mask_words + 1) > words)
    return 11;
  if (settle < 1) return 12;
  if (enables == 0) return 13;
  if (!((m->reg[R_POLY0 + top_bit / 32] >> (top_bit % 32)) & 1u)) return 14;
  if (topup && (channels < 1 || channels > channel_max)) return 15;
  if (topup && (mode & AMB_MODE_STREAM_STORE) &&
      (stream_len < 1 || base_stream + stream_len > words))
    return 16;
  if (topup && (mode & AMB_MODE_STREAM_STORE) && (mode & AMB_MODE_DUMP) &&
      base_stream < base_dump + icount * m->sig_words && base_dump < base_stream + stream_len)
    return 17;

  // Codes 18 to 21 depend on SE_PIPE, which the model does not hold
  int phases = (int)m->reg[R_TP_PHASES];
  if (phases < 1 || phases > m->tp_phases || m->reg[R_TP_START0] != 0) return 22;
  for (int j = 1; j < phases; j++) {
    uint32_t start = m->reg[R_TP_START0 + j];
    if (start <= m->reg[R_TP_START0 + j - 1] || start >= (uint32_t)(ilength * icount)) return 22;
  }
  if (m->reg[R_POWER] < 1 || m->reg[R_POWER] > (uint32_t)m->pwr_limit) return 23;
  return -1;
}

// ----------------------------------------------------------------------------
// Channel words
// ----------------------------------------------------------------------------

int amb_model_chan_push(int handle, uint32_t word) {
  model_t *m = get(handle);
  if (!m) return -1;
  if (m->queue_count == m->queue_size) {
    uint32_t *grown = (uint32_t *)malloc(sizeof(uint32_t) * (size_t)m->queue_size * 2);
    if (!grown) return -1;
    for (int i = 0; i < m->queue_count; i++)
      grown[i] = m->queue[(m->queue_head + i) % m->queue_size];
    free(m->queue);
    m->queue      = grown;
    m->queue_head = 0;
    m->queue_size *= 2;
  }
  m->queue[(m->queue_head + m->queue_count) % m->queue_size] = word;
  m->queue_count++;
  return m->queue_count;
}

int amb_model_chan_consumed(int handle) {
  model_t *m = get(handle);
  return m ? m->consumed : -1;
}

static int chan_available(const model_t *m) {
  return m->stream_store || m->queue_count > 0;
}

static uint32_t chan_take(model_t *m) {
  uint32_t word;
  uint32_t mask = (1u << m->active_channels) - 1u;

  if (m->stream_store) {
    int      per_word = 64 / m->active_channels;
    uint64_t value    = m->store[(int)m->reg[R_STREAM_BASE] + m->stream_word];
    word              = (uint32_t)(value >> (m->stream_sub * m->active_channels)) & mask;
    if (++m->stream_sub == per_word) {
      m->stream_sub = 0;
      if (++m->stream_word == (int)m->reg[R_STREAM_WORDS]) m->stream_word = 0;
    }
  } else {
    word          = m->queue[m->queue_head] & mask;
    m->queue_head = (m->queue_head + 1) % m->queue_size;
    m->queue_count--;
  }
  m->consumed++;
  return word;
}

int amb_model_inject_cell(int handle, int channel) {
  model_t *m = get(handle);
  if (!m || channel < 0 || channel >= AMB_MAX_CHANNELS) return -1;
  int active = (int)field(m->reg[R_TOPUP], 4, 0);
  if (active > AMB_MAX_CHANNELS) return -1;
  return m->inject_cell[active][channel];
}

static void injection(const model_t *m, uint32_t word, uint32_t *inject) {
  func_t sum = {0, 0};
  for (int ch = 0; ch < m->active_channels; ch++)
    if ((word >> ch) & 1u) sum = func_xor(sum, m->inject_vec[m->active_channels][ch]);
  vclear(inject, AMB_MAX_PRPG_W);
  inject[0] = (uint32_t)sum.lo;
  inject[1] = (uint32_t)(sum.lo >> 32);
  inject[2] = (uint32_t)sum.hi;
  inject[3] = (uint32_t)(sum.hi >> 32);
}

// ----------------------------------------------------------------------------
// Session
// ----------------------------------------------------------------------------

int amb_model_session_start(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;
  if (amb_model_config_check(handle) >= 0) return -1;

  uint32_t mode = m->reg[R_MODE];
  m->topup           = (mode & AMB_MODE_TOPUP) != 0;
  m->plain           = (mode & AMB_MODE_PLAIN) != 0;
  m->static_enable   = (mode & AMB_MODE_STATIC_MASK) != 0;
  m->pattern_enable  = (mode & AMB_MODE_PATTERN_MASK) != 0;
  m->dump_enable     = (mode & AMB_MODE_DUMP) != 0;
  m->stream_store    = m->topup && (mode & AMB_MODE_STREAM_STORE) != 0;
  m->length          = (int)field(m->reg[R_LENGTH], 12, 0);
  m->interval_length = (int)field(m->reg[R_PATTERNS], 15, 0);
  m->interval_count  = (int)field(m->reg[R_PATTERNS], 24, 16);
  m->patterns        = m->interval_length * m->interval_count;
  m->reseed_period   = (int)field(m->reg[R_RESEED], 15, 0);
  m->seed_count      = (int)field(m->reg[R_RESEED], 24, 16);
  m->hold            = m->topup ? 0 : (int)field(m->reg[R_HOLD], 10, 0);
  m->stride          = (int)field(m->reg[R_HOLD], 26, 16);
  m->active_channels = (int)field(m->reg[R_TOPUP], 4, 0);
  m->warmup          = m->topup ? topup_warmup(m, m->active_channels) : 0;
  for (int w = 0; w < AMB_WIDE_WORDS; w++) m->poly[w] = m->reg[R_POLY0 + w];

  for (int c = 0; c < m->chains; c++) {
    int g       = group_of(m, c);
    m->k_of[c]  = (uint8_t)field(m->reg[R_SHAPE], 3 * g + 2, 3 * g);
  }

  // phase table shadow
  m->tp_count = (int)m->reg[R_TP_PHASES];
  for (int j = 0; j < AMB_MAX_PHASES; j++) {
    m->tp_start[j] = (int)m->reg[R_TP_START0 + j];
    for (int w = 0; w < 2; w++) {
      m->tp_mask[0][j][w] = m->reg[R_TP_CTRL0 + 2 * j + w];
      m->tp_mask[1][j][w] = m->reg[R_TP_OBS0 + 2 * j + w];
    }
  }

  // static mask, read once at the start
  uint32_t bits[AMB_CHAIN_WORDS];
  store_bits(m, (int)m->reg[R_SMASK_BASE], m->chains, bits);
  for (int c = 0; c < m->chains; c++)
    m->static_mask[c] = (uint8_t)(m->static_enable && vget(bits, c));

  m->load            = 0;
  m->pass            = 0;
  m->tick            = 0;
  m->load_begun      = 0;
  m->force           = 1;
  m->pmask_next      = 0;
  m->pending_observe = 0;
  m->done_intervals  = 0;
  m->fail_interval   = -1;
  m->queue_count     = 0;
  m->queue_head      = 0;
  m->consumed        = 0;
  m->stream_word     = 0;
  m->stream_sub      = 0;
  memset(m->match, -1, sizeof(m->match));
  memset(m->signature, 0, sizeof(m->signature));
  vclear(m->misr, m->misr_w);
  vclear(m->ring, m->prpg_w);
  vclear(m->slice, m->chains);
  for (int f = 0; f < AMB_INFO_FIELDS; f++) m->info[f] = 0;
  m->active = 1;
  return 0;
}

static void load_seed(model_t *m, int seed) {
  store_bits(m, (int)m->reg[R_SEED_BASE] + seed * m->seed_words, m->prpg_w, m->ring);
}

// Per-pattern mask of `pattern`, from the sorted mask list.
static void pattern_mask(model_t *m, int pattern, uint8_t *out) {
  int count = (int)m->reg[R_PMASK_COUNT];
  int entry = m->mask_words + 1;
  int base  = (int)m->reg[R_PMASK_BASE];

  memset(out, 0, (size_t)m->chains);
  while (m->pmask_next < count) {
    int header = base + m->pmask_next * entry;
    int number = (int)(m->store[header] & 0xFFFFFFu);
    if (number > pattern) break;
    m->pmask_next++;
    if (number == pattern) {
      uint32_t bits[AMB_CHAIN_WORDS];
      store_bits(m, header + 1, m->chains, bits);
      for (int c = 0; c < m->chains; c++) out[c] = (uint8_t)vget(bits, c);
      break;
    }
  }
}

// Sets up load p: seed, CSR set, masks and held chains.
static void begin_load(model_t *m) {
  int p = m->load;
  int P = m->patterns;

  m->seed_loaded = -1;
  if (m->topup) {
    vclear(m->ring, m->prpg_w);
    memset(m->si, 0, sizeof(m->si));
  } else if (p == 0) {
    load_seed(m, 0);
    m->seed_loaded = 0;
  } else if (m->reseed_period > 0 && p < P && p % m->reseed_period == 0) {
    m->seed_loaded = (p / m->reseed_period) % m->seed_count;
    load_seed(m, m->seed_loaded);
  }

  // csr(p) is csr(1) rotated by (p-1)*s, load 0 uses csr(1)
  int csr_load = p < 1 ? 1 : p;
  int rotation = (int)(((int64_t)(csr_load - 1) * m->stride) % m->chains);
  memset(m->set, 0, (size_t)m->chains);
  for (int c = 0; c < m->hold; c++) m->set[(c + rotation) % m->chains] = 1;

  uint8_t pmask[AMB_MAX_CHAINS];
  memset(pmask, 0, sizeof(pmask));
  if (p >= 1 && m->pattern_enable) pattern_mask(m, p - 1, pmask);
  for (int c = 0; c < m->chains; c++)
    m->mask[c] = (uint8_t)(p >= 1 && (m->static_mask[c] || pmask[c]));

  int split = m->hold > 0 && (p == 0 || p == P);
  m->passes = split ? 2 : 1;
  for (int c = 0; c < m->chains; c++)
    m->held[c] = (uint8_t)(!split && p >= 1 && p <= P - 1 && m->set[c] && !m->mask[c]);

  m->warm_done  = 0;
  m->load_begun = 1;
}

// Phase-shifter output j from the current ring.
static int ps_output(const model_t *m, int j) {
  int value = 0;
  for (int i = 0; i < m->ps_taps; i++) value ^= vget(m->ring, m->taps[j][i]);
  return value;
}

int amb_model_next_tick(int handle, uint32_t *scan_in, uint32_t *shift_en,
                        int *info) {
  model_t *m = get(handle);
  if (!m) return AMB_ERR_ARG;
  if (!m->active) return AMB_ERR_NO_SESSION;
  if (m->pending_observe) return AMB_ERR_NO_OBSERVE;
  if (m->load > m->patterns) {
    m->active = 0;
    return AMB_END;
  }

  if (!m->load_begun) begin_load(m);

  // top-up warm-up with the chains stopped
  uint32_t inject[AMB_WIDE_WORDS];
  int warm = m->load < m->patterns ? m->warmup : 0;
  while (m->warm_done < warm) {
    if (!chan_available(m)) return AMB_ERR_STREAM;
    injection(m, chan_take(m), inject);
    amb_ring_step(m->prpg_w, m->poly, m->ring, inject);
    m->warm_done++;
  }
  if (m->topup && !chan_available(m)) return AMB_ERR_STREAM;

  int p     = m->load;
  int first = m->pass == 0 && m->tick == 0;
  int last  = m->pass == m->passes - 1 && m->tick == m->length - 1;

  // shaper
  func_t  ring = func_of(m->ring);
  uint8_t ctrl[AMB_MAX_CHAINS];
  for (int c = 0; c < m->chains && !m->topup; c++) ctrl[c] = (uint8_t)ps_output(m, 2 * c + 1);
  for (int c = 0; c < m->chains; c++) {
    int gate = m->topup || m->plain || m->force || m->k_of[c] == 0;
    if (!gate) {
      gate = 1;
      for (int i = 0; i < m->k_of[c]; i++) gate &= ctrl[(c + i) % m->chains];
    }
    if (!gate) continue;
    if (!m->topup)
      m->si[c] = (uint8_t)ps_output(m, 2 * c);
    else if (c & 1)
      m->si[c] ^= (uint8_t)func_parity(ring, m->topup_vec[c]);
    else
      m->si[c] = (uint8_t)func_parity(ring, m->topup_vec[c]);
  }
  m->force = 0;

  // shift enables
  int held = 0;
  for (int c = 0; c < m->chains; c++) {
    int enable;
    if (m->passes == 2)
      enable = (m->pass == 0) ? !m->set[c] : m->set[c];
    else
      enable = !m->held[c];
    m->shift_en[c] = (uint8_t)enable;
    held += !enable;
  }

  // ring advance
  if (m->topup) {
    injection(m, chan_take(m), inject);
    amb_ring_step(m->prpg_w, m->poly, m->ring, inject);
  } else {
    amb_ring_step(m->prpg_w, m->poly, m->ring, NULL);
  }

  if (scan_in) {
    vclear(scan_in, m->chains);
    for (int c = 0; c < m->chains; c++) vput(scan_in, c, m->si[c]);
  }
  if (shift_en) {
    vclear(shift_en, m->chains);
    for (int c = 0; c < m->chains; c++) vput(shift_en, c, m->shift_en[c]);
  }

  int observe                   = p >= 1;
  m->info[AMB_INFO_LOAD]         = p;
  m->info[AMB_INFO_PASS]         = m->pass;
  m->info[AMB_INFO_TICK]         = m->tick;
  m->info[AMB_INFO_OBSERVE]      = observe;
  m->info[AMB_INFO_INTERVAL_END] = observe && last && p % m->interval_length == 0;
  m->info[AMB_INFO_INTERVAL]     = observe ? (p - 1) / m->interval_length : -1;
  m->info[AMB_INFO_SEED]         = first ? m->seed_loaded : -1;
  m->info[AMB_INFO_HELD]         = held;
  m->info[AMB_INFO_WARMUP]       = first ? warm : 0;
  m->info[AMB_INFO_FIRST]        = first;
  m->info[AMB_INFO_LAST]         = last;
  if (info) memcpy(info, m->info, sizeof(m->info));
  m->pending_observe = observe;

  // position
  if (++m->tick == m->length) {
    m->tick = 0;
    if (++m->pass == m->passes) {
      m->pass       = 0;
      m->load_begun = 0;
      m->load++;
    }
  }
  return AMB_OK;
}

int amb_model_tick_info(int handle, int field_index) {
  model_t *m = get(handle);
  if (!m || field_index < 0 || field_index >= AMB_INFO_FIELDS) return -1;
  return m->info[field_index];
}

static void end_interval(model_t *m, int k) {
  memcpy(m->signature[k], m->misr, sizeof(m->misr));

  uint32_t golden[AMB_WIDE_WORDS];
  store_bits(m, (int)m->reg[R_GOLD_BASE] + k * m->sig_words, m->misr_w, golden);
  m->match[k] = (int8_t)vequal(golden, m->misr, m->misr_w);
  if (!m->match[k] && m->fail_interval < 0) m->fail_interval = k;

  if (m->dump_enable)
    store_put_bits(m, (int)m->reg[R_DUMP_BASE] + k * m->sig_words, m->misr_w, m->misr);

  m->done_intervals = k + 1;
  vclear(m->misr, m->misr_w);
}

int amb_model_observe(int handle, const uint32_t *scan_out, uint32_t *chan_out) {
  model_t *m = get(handle);
  if (!m || !scan_out) return AMB_ERR_ARG;
  if (chan_out) chan_out[0] = 0;
  if (!m->pending_observe) return m->active ? AMB_END : AMB_ERR_NO_SESSION;
  m->pending_observe = 0;

  // drop vector
  vclear(m->slice, m->chains);
  for (int c = 0; c < m->chains; c++)
    if (vget(scan_out, c) && m->shift_en[c] && !m->mask[c]) vput(m->slice, c, 1);

  // compactors
  uint32_t x[AMB_WIDE_WORDS] = {0};
  uint32_t channel           = 0;
  for (int c = 0; c < m->chains; c++) {
    if (!vget(m->slice, c)) continue;
    for (int w = 0; w < AMB_WIDE_WORDS; w++) x[w] ^= m->misr_col[c].w[w];
    channel ^= m->chan_col[c];
  }
  amb_misr_step(m->misr_w, m->misr_poly, m->misr, x);
  if (chan_out) chan_out[0] = channel;

  if (m->info[AMB_INFO_INTERVAL_END]) end_interval(m, m->info[AMB_INFO_INTERVAL]);
  return AMB_OK;
}

void amb_model_last_slice(int handle, uint32_t *slice) {
  model_t *m = get(handle);
  if (!m || !slice) return;
  memcpy(slice, m->slice, sizeof(uint32_t) * (size_t)words_of(m->chains));
}

int amb_model_patterns(int handle) {
  model_t *m = get(handle);
  return m ? m->patterns : -1;
}

int amb_model_total_ticks(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;
  int64_t ticks = (int64_t)(m->patterns + 1) * m->length;
  if (m->hold > 0) ticks += 2 * (int64_t)m->length;
  return ticks > 0x7FFFFFFF ? 0x7FFFFFFF : (int)ticks;
}

int amb_model_tp_phase(int handle, int pattern) {
  model_t *m = get(handle);
  if (!m || m->tp_count < 1) return -1;
  if (m->topup) return 0;
  int phase = 0;
  for (int j = 1; j < m->tp_count; j++)
    if (pattern >= m->tp_start[j]) phase = j;
  return phase;
}

uint32_t amb_model_tp_enable(int handle, int kind, int pattern, int word) {
  model_t *m     = get(handle);
  int      phase = amb_model_tp_phase(handle, pattern);
  if (phase < 0 || kind < 0 || kind > 1 || word < 0 || word > 1) return 0;
  return m->tp_mask[kind][phase][word];
}

int amb_model_session_active(int handle) {
  model_t *m = get(handle);
  return m ? m->active : 0;
}

void amb_model_ring_state(int handle, uint32_t *ring) {
  model_t *m = get(handle);
  if (!m || !ring) return;
  memcpy(ring, m->ring, sizeof(uint32_t) * (size_t)words_of(m->prpg_w));
}

void amb_model_misr_state(int handle, uint32_t *misr) {
  model_t *m = get(handle);
  if (!m || !misr) return;
  memcpy(misr, m->misr, sizeof(uint32_t) * (size_t)words_of(m->misr_w));
}

// ----------------------------------------------------------------------------
// Intervals
// ----------------------------------------------------------------------------

int amb_model_intervals_done(int handle) {
  model_t *m = get(handle);
  return m ? m->done_intervals : -1;
}

int amb_model_signature(int handle, int interval, uint32_t *signature) {
  model_t *m = get(handle);
  if (!m || interval < 0 || interval >= m->done_intervals) return -1;
  memcpy(signature, m->signature[interval], sizeof(uint32_t) * (size_t)words_of(m->misr_w));
  return 0;
}

int amb_model_golden_match(int handle, int interval) {
  model_t *m = get(handle);
  if (!m || interval < 0 || interval >= m->done_intervals) return -1;
  return m->match[interval];
}

int amb_model_fail_interval(int handle) {
  model_t *m = get(handle);
  return m ? m->fail_interval : -1;
}

int amb_model_sig_words(int handle) {
  model_t *m = get(handle);
  return m ? (m->misr_w + m->channels - 1) / m->channels : -1;
}

uint32_t amb_model_sig_word(int handle, int interval, int index) {
  model_t *m = get(handle);
  if (!m || interval < 0 || interval >= m->done_intervals) return 0;
  uint32_t word = 0;
  for (int b = 0; b < m->channels; b++) {
    int bit = index * m->channels + b;
    if (bit < m->misr_w && vget(m->signature[interval], bit)) word |= 1u << b;
  }
  return word;
}

// ----------------------------------------------------------------------------
// Top-up cube solver
// ----------------------------------------------------------------------------

int amb_model_words_per_load(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;
  int length   = (int)field(m->reg[R_LENGTH], 12, 0);
  int channels = (int)field(m->reg[R_TOPUP], 4, 0);
  if (channels < 1) return -1;
  return topup_warmup(m, channels) + length;
}

int amb_model_warmup(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;
  int channels = (int)field(m->reg[R_TOPUP], 4, 0);
  return channels < 1 ? -1 : topup_warmup(m, channels);
}

void amb_model_cube_clear(int handle) {
  model_t *m = get(handle);
  if (m) m->cube_count = 0;
}

int amb_model_cube_set(int handle, int tick, int chain, int value) {
  model_t *m = get(handle);
  if (!m || tick < 0 || tick >= AMB_MAX_LEN || chain < 0 || chain >= m->chains)
    return -1;
  if (m->cube_count == m->cube_size) {
    care_t *grown = (care_t *)realloc(m->cube, sizeof(care_t) * (size_t)m->cube_size * 2);
    if (!grown) return -1;
    m->cube = grown;
    m->cube_size *= 2;
  }
  m->cube[m->cube_count].tick  = tick;
  m->cube[m->cube_count].chain = chain;
  m->cube[m->cube_count].value = (uint8_t)(value & 1);
  m->cube_count++;
  return m->cube_count;
}

static int care_order(const void *a, const void *b) {
  const care_t *x = (const care_t *)a;
  const care_t *y = (const care_t *)b;
  return (x->tick != y->tick) ? x->tick - y->tick : x->chain - y->chain;
}

// The solver follows the set of states that agree with the care bits seen
// so far, an affine space p + span(basis), so its cost grows with L and not
// with L squared. A state holds the accumulator (cells 0 to 127, the value
// the scan-in registers integrate) below the ring (cells 128 to 255). Every
// basis vector has its own highest cell, its top. Ranking the ring above the
// accumulator keeps the tops distinct through both the integration and the
// ring step, so reduction stays a walk from the top down. The space after
// each word's equations is kept for the backward pass that picks the words.
#define STATE_CELLS 256
#define RING_BASE   128

typedef struct {
  uint64_t w[4];
} state_t;

typedef struct space {
  state_t  point;
  uint64_t present[4];
  state_t  slot[STATE_CELLS];
} space_t;

static inline int state_top(const state_t *a) {
  for (int w = 3; w >= 0; w--)
    if (a->w[w]) return 64 * w + 63 - __builtin_clzll(a->w[w]);
  return -1;
}

static inline int state_bit(const state_t *a, int i) { return (int)((a->w[i >> 6] >> (i & 63)) & 1u); }

static inline void state_xor(state_t *a, const state_t *b) {
  for (int w = 0; w < 4; w++) a->w[w] ^= b->w[w];
}

static inline int state_zero(const state_t *a) { return (a->w[0] | a->w[1] | a->w[2] | a->w[3]) == 0; }

static inline int state_parity(const state_t *a, const state_t *h) {
  return __builtin_parityll((a->w[0] & h->w[0]) ^ (a->w[1] & h->w[1]) ^ (a->w[2] & h->w[2]) ^
                            (a->w[3] & h->w[3]));
}

static state_t state_of_ring(func_t ring) {
  state_t s = {{0, 0, ring.lo, ring.hi}};
  return s;
}

static state_t state_of_sum(func_t sum) {
  state_t s = {{sum.lo, sum.hi, 0, 0}};
  return s;
}

// One ring step and its inverse. The accumulator is left alone.
static void state_forward(state_t *s, func_t poly) {
  int feedback = (int)(s->w[2] & 1u);
  s->w[2]      = (s->w[2] >> 1) | (s->w[3] << 63);
  s->w[3] >>= 1;
  if (feedback) {
    s->w[2] ^= poly.lo;
    s->w[3] ^= poly.hi;
  }
}

static void state_backward(state_t *s, func_t poly, int width) {
  int feedback = state_bit(s, RING_BASE + width - 1);
  if (feedback) {
    s->w[2] ^= poly.lo;
    s->w[3] ^= poly.hi;
  }
  s->w[3] = (s->w[3] << 1) | (s->w[2] >> 63);
  s->w[2] = (s->w[2] << 1) | (uint64_t)feedback;
}

// The scan-in registers add the ring to the accumulator
static void state_integrate(state_t *s) {
  s->w[0] ^= s->w[2];
  s->w[1] ^= s->w[3];
}

static void state_unintegrate(state_t *s) { state_integrate(s); }

static void space_reduce(const space_t *space, state_t *v) {
  for (int w = 3; w >= 0; w--)
    for (uint64_t bits; (bits = v->w[w] & space->present[w]) != 0;)
      state_xor(v, &space->slot[64 * w + 63 - __builtin_clzll(bits)]);
}

static void space_insert(space_t *space, const state_t *v) {
  int top                    = state_top(v);
  space->slot[top]           = *v;
  space->present[top >> 6] |= 1ull << (top & 63);
}

// Restricts the space to states with parity(h & state) = value. Returns 0
// when no state is left.
static int space_restrict(space_t *space, const state_t *h, int value) {
  int pivot = -1;
  for (int w = 0; w < 4; w++)
    for (uint64_t bits = space->present[w]; bits; bits &= bits - 1) {
      int i = 64 * w + __builtin_ctzll(bits);
      if (!state_parity(&space->slot[i], h)) continue;
      if (pivot < 0)
        pivot = i;
      else
        state_xor(&space->slot[i], &space->slot[pivot]);
    }
  if (pivot < 0) return state_parity(&space->point, h) == value;

  // the pivot has the lowest top, so the others keep theirs
  if (state_parity(&space->point, h) != value) state_xor(&space->point, &space->slot[pivot]);
  space->present[pivot >> 6] &= ~(1ull << (pivot & 63));
  return 1;
}

static void space_integrate(space_t *space) {
  for (int w = 2; w < 4; w++)
    for (uint64_t bits = space->present[w]; bits; bits &= bits - 1)
      state_integrate(&space->slot[64 * w + __builtin_ctzll(bits)]);
  state_integrate(&space->point);
}

// Advances the ring of every state by one tick and adds the injected
// directions. Before the step only the vector with the lowest top keeps ring
// cell 0, and it then takes ring cell W-1 as its top. Every other ring top
// moves down by one.
static void space_advance(space_t *space, func_t poly, int width, const state_t *inject,
                          int channels) {
  int low = -1;
  for (int w = 2; w < 4; w++)
    for (uint64_t bits = space->present[w]; bits; bits &= bits - 1) {
      int i = 64 * w + __builtin_ctzll(bits);
      if (!(space->slot[i].w[2] & 1u)) continue;
      if (low < 0)
        low = i;
      else
        state_xor(&space->slot[i], &space->slot[low]);
    }

  state_t wrapped = {{0, 0, 0, 0}};
  if (low >= 0) {
    wrapped = space->slot[low];
    state_forward(&wrapped, poly);
    space->present[low >> 6] &= ~(1ull << (low & 63));
  }
  uint64_t ring[2] = {space->present[2], space->present[3]};
  space->present[2] = (ring[0] >> 1) | (ring[1] << 63);
  space->present[3] = ring[1] >> 1;
  for (int i = RING_BASE + 1; i < RING_BASE + width; i++)
    if ((ring[(i - RING_BASE) >> 6] >> ((i - RING_BASE) & 63)) & 1u) {
      space->slot[i - 1] = space->slot[i];
      state_forward(&space->slot[i - 1], poly);
    }
  if (low >= 0) space_insert(space, &wrapped);
  state_forward(&space->point, poly);

  for (int ch = 0; ch < channels; ch++) {
    state_t v = inject[ch];
    space_reduce(space, &v);
    if (!state_zero(&v)) space_insert(space, &v);
  }
}

// One step back: picks the word u with A*x + B*u = next for some x in the
// kept space, and returns x in *next.
static void space_step_back(const space_t *space, state_t *next, func_t poly, int width,
                            const state_t *inject, int channels, uint32_t *word) {
  state_t target = *next;
  state_backward(&target, poly, width);
  state_xor(&target, &space->point);
  space_reduce(space, &target);

  // elimination over the channels' reduced directions, tagged by channel
  state_t  column[AMB_MAX_CHANNELS];
  uint32_t tag[AMB_MAX_CHANNELS];
  int      rows = 0;
  for (int ch = 0; ch < channels; ch++) {
    state_t v = inject[ch];
    state_backward(&v, poly, width);
    space_reduce(space, &v);
    uint32_t t = 1u << ch;
    for (int r = 0; r < rows; r++)
      if (state_bit(&v, state_top(&column[r]))) {
        state_xor(&v, &column[r]);
        t ^= tag[r];
      }
    if (state_zero(&v)) continue;
    int top = state_top(&v);
    for (int r = 0; r < rows; r++)
      if (state_bit(&column[r], top)) {
        state_xor(&column[r], &v);
        tag[r] ^= t;
      }
    column[rows] = v;
    tag[rows++]  = t;
  }
  uint32_t used = 0;
  for (int r = 0; r < rows; r++)
    if (state_bit(&target, state_top(&column[r]))) used ^= tag[r];

  for (int ch = 0; ch < channels; ch++)
    if ((used >> ch) & 1u) state_xor(next, &inject[ch]);
  state_backward(next, poly, width);
  *word = used;
}

int amb_model_cube_solve(int handle) {
  model_t *m = get(handle);
  if (!m) return -1;

  int length   = (int)field(m->reg[R_LENGTH], 12, 0);
  int channels = (int)field(m->reg[R_TOPUP], 4, 0);
  int limit    = m->channels < m->prpg_w - 16 ? m->channels : m->prpg_w - 16;
  if (channels < 1 || channels > limit || length < 1 || length > AMB_MAX_LEN) return -1;
  for (int i = 0; i < m->cube_count; i++)
    if (m->cube[i].tick >= length) return -1;

  uint32_t mask[AMB_WIDE_WORDS] = {0};
  for (int w = 0; w < words_of(m->prpg_w); w++) mask[w] = m->reg[R_POLY0 + w];
  vtrim(mask, m->prpg_w);
  func_t poly = func_of(mask);

  state_t inject[AMB_MAX_CHANNELS];
  for (int ch = 0; ch < channels; ch++) inject[ch] = state_of_ring(m->inject_vec[channels][ch]);

  int      warmup = topup_warmup(m, channels);
  int      words  = warmup + length;
  if (m->kept_size < words) {
    free(m->kept);
    m->kept      = (space_t *)malloc(sizeof(space_t) * (size_t)words);
    m->kept_size = m->kept ? words : 0;
    if (!m->kept) return -1;
  }
  space_t *kept = m->kept;

  qsort(m->cube, (size_t)m->cube_count, sizeof(care_t), care_order);

  // forward: the states left after each word's equations
  space_t space;
  memset(&space, 0, sizeof(space));
  int result = 1;
  int next   = 0;
  for (int word = 0; word < words && result; word++) {
    int tick = word - warmup;
    if (tick >= 0) space_integrate(&space);
    while (tick >= 0 && next < m->cube_count && m->cube[next].tick == tick && result) {
      const care_t *care = &m->cube[next++];
      // odd chains see the running sum
      state_t       h    = (care->chain & 1) ? state_of_sum(m->topup_vec[care->chain])
                                           : state_of_ring(m->topup_vec[care->chain]);
      result = space_restrict(&space, &h, care->value);
    }
    kept[word] = space;
    space_advance(&space, poly, m->prpg_w, inject, channels);
  }

  // backward: a state in every kept space, linked by the channel words
  if (result) {
    state_t state            = kept[words - 1].point;
    m->cube_words[words - 1] = 0;
    for (int word = words - 2; word >= 0; word--) {
      if (word + 1 >= warmup) state_unintegrate(&state);
      space_step_back(&kept[word], &state, poly, m->prpg_w, inject, channels, &m->cube_words[word]);
    }
    if (!state_zero(&state)) result = -1;
  }
  return result;
}

uint32_t amb_model_cube_word(int handle, int index) {
  model_t *m = get(handle);
  if (!m || index < 0 || index >= AMB_MAX_WORDS) return 0;
  return m->cube_words[index];
}
