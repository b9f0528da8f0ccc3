// ============================================================================
// test_model.c : stand-alone checks of the reference model
// ============================================================================

#include <stdarg.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "amb_model.h"

// ----------------------------------------------------------------------------
// Reporting
// ----------------------------------------------------------------------------

static int passed, failed;

static int check(int ok, const char *format, ...) {
  va_list args;
  va_start(args, format);
  printf("%s ", ok ? "PASS" : "FAIL");
  vprintf(format, args);
  printf("\n");
  va_end(args);
  if (ok)
    passed++;
  else
    failed++;
  return ok;
}

// ----------------------------------------------------------------------------
// Helpers
// ----------------------------------------------------------------------------

static uint64_t rng_state = 0x2545F4914F6CDD1Dull;

static uint64_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int bit(const uint32_t *v, int i) { return (int)((v[i >> 5] >> (i & 31)) & 1u); }

static void put(uint32_t *v, int i, int b) {
  if (b)
    v[i >> 5] |= 1u << (i & 31);
  else
    v[i >> 5] &= ~(1u << (i & 31));
}

static int popcount(const uint32_t *v, int words) {
  int count = 0;
  for (int w = 0; w < words; w++) count += __builtin_popcount(v[w]);
  return count;
}

// GF(2) rank of `count` vectors of `width` bits.
static int rank_of(uint32_t vectors[][AMB_WIDE_WORDS], int count, int width) {
  uint32_t rows[8][AMB_WIDE_WORDS];
  int      rank = 0;
  memcpy(rows, vectors, sizeof(uint32_t) * AMB_WIDE_WORDS * (size_t)count);
  for (int col = 0; col < width && rank < count; col++) {
    int pivot = -1;
    for (int r = rank; r < count; r++)
      if (bit(rows[r], col)) pivot = r;
    if (pivot < 0) continue;
    uint32_t swap[AMB_WIDE_WORDS];
    memcpy(swap, rows[pivot], sizeof(swap));
    memcpy(rows[pivot], rows[rank], sizeof(swap));
    memcpy(rows[rank], swap, sizeof(swap));
    for (int r = 0; r < count; r++)
      if (r != rank && bit(rows[r], col))
        for (int w = 0; w < AMB_WIDE_WORDS; w++) rows[r][w] ^= rows[rank][w];
    rank++;
  }
  return rank;
}

static const int builds[][2] = {{24, 8}, {24, 1024}, {64, 256}, {128, 8}, {128, 1024}};
static const int table_t[]   = {3, 7, 3, 3, 3};
static const int table_m[]   = {14, 21, 40, 14, 72};
static const int table_sep[] = {9, 2, 23, 113, 55};
#define BUILDS 5

// builds whose last chains take the classes 4 to 6
static const int odd_builds[][2] = {{24, 9}, {32, 10}, {40, 11}, {64, 1023}, {128, 1021}};
#define ODD_BUILDS 5

static int new_model(int chains, int prpg_w, int misr_w, int groups, int channels) {
  return amb_model_new(chains, 4096, prpg_w, misr_w, groups, channels, 64, 64, 4096);
}

static void write_random_seeds(int h, int base, int count, int prpg_w) {
  int words = (prpg_w + 63) / 64;
  for (int i = 0; i < count * words; i++)
    amb_model_store_write(h, base + i, (uint32_t)rng(), (uint32_t)rng());
}

static void set_k(int h, int groups, int k) {
  uint32_t shape = 0;
  for (int g = 0; g < groups; g++) shape |= (uint32_t)k << (3 * g);
  amb_model_reg_write(h, AMB_REG_SHAPE, shape);
}

// ----------------------------------------------------------------------------
// Ring generator
// ----------------------------------------------------------------------------

static void test_ring_period(void) {
  for (int width = 16; width <= 24; width++) {
    uint32_t poly[AMB_WIDE_WORDS] = {0}, state[AMB_WIDE_WORDS] = {1, 0, 0, 0};
    amb_default_poly(width, poly);
    uint64_t period = 0, limit = 1ull << width;
    do {
      amb_ring_step(width, poly, state, NULL);
      period++;
    } while (!(state[0] == 1 && period > 0) && period <= limit);
    check(period == limit - 1, "ring period W=%d: %llu (expected %llu)", width,
          (unsigned long long)period, (unsigned long long)(limit - 1));
  }
}

static void test_ring_step(void) {
  // r'[i] = r[i+1] ^ (POLY[i] & r[0]) with a hand-made 16-bit example
  uint32_t poly[AMB_WIDE_WORDS]  = {0xB400, 0, 0, 0};
  uint32_t state[AMB_WIDE_WORDS] = {0x0001, 0, 0, 0};
  amb_ring_step(16, poly, state, NULL);
  int ok = state[0] == 0xB400;
  amb_ring_step(16, poly, state, NULL);
  ok = ok && state[0] == 0x5A00;
  uint32_t inject[AMB_WIDE_WORDS] = {0x0003, 0, 0, 0};
  amb_ring_step(16, poly, state, inject);
  ok = ok && state[0] == 0x2D03;
  check(ok, "ring step, feedback and injection on a 16-bit example");
}

// ----------------------------------------------------------------------------
// Phase shifter
// ----------------------------------------------------------------------------

static uint64_t binomial(int n, int k) {
  if (k < 0 || n < k) return 0;
  uint64_t r = 1;
  for (int i = 1; i <= k; i++) r = r * (uint64_t)(n - k + i) / (uint64_t)i;
  return r;
}

static void test_ps_params(void) {
  for (int b = 0; b < BUILDS; b++) {
    int t, m, span, sep;
    amb_ps_params(builds[b][0], builds[b][1], &t, &m, &span, &sep);
    check(t == table_t[b] && span == table_m[b] && sep == table_sep[b],
          "phase-shifter parameters PRPG_W=%d CHAINS=%d: T=%d M=%d SEP=%d", builds[b][0],
          builds[b][1], t, span, sep);
  }
}

static void test_ps_shapes(void) {
  for (int b = 0; b < BUILDS + ODD_BUILDS; b++) {
    int w      = b < BUILDS ? builds[b][0] : odd_builds[b - BUILDS][0];
    int chains = b < BUILDS ? builds[b][1] : odd_builds[b - BUILDS][1];
    int t, m, span, sep, ok = 1;
    amb_ps_params(w, chains, &t, &m, &span, &sep);
    for (int j = 0; j < 2 * chains && ok; j++) {
      int cells[7];
      ok = amb_ps_taps(w, chains, j, cells) == t;

      // ascending within the span, colex rank of the shape is j
      uint64_t rank = 0;
      for (int i = 1; i < t && ok; i++) {
        int offset = cells[i] - cells[0];
        ok         = cells[i] > cells[i - 1] && cells[i] <= span && offset <= m;
        rank += binomial(offset - 1, i);
      }
      ok = ok && cells[0] >= 0 && rank == (uint64_t)j;

      // class of the top cell
      int quads = 4 * (chains / 4), c = j / 2;
      int cls   = (j & 1) ? ((c < quads) ? c % 4 : 4 + c - quads) : 7;
      ok        = ok && (span - cells[t - 1]) % 8 == cls;
    }
    check(ok, "phase-shifter taps PRPG_W=%d CHAINS=%d: shapes, ranks, classes", w, chains);
  }
}

static void test_ps_rank(void) {
  for (int b = 0; b < BUILDS + ODD_BUILDS; b++) {
    int w      = b < BUILDS ? builds[b][0] : odd_builds[b - BUILDS][0];
    int chains = b < BUILDS ? builds[b][1] : odd_builds[b - BUILDS][1];
    int worst = 5;
    for (int c = 0; c < chains; c++) {
      uint32_t rows[5][AMB_WIDE_WORDS];
      memset(rows, 0, sizeof(rows));
      amb_ps_vector(w, chains, 2 * c, rows[0]);
      for (int i = 0; i < 4; i++) amb_ps_vector(w, chains, 2 * ((c + i) % chains) + 1, rows[i + 1]);
      for (int k = 0; k <= 4; k++) {
        int r = rank_of(rows, k + 1, w);
        if (r - k < worst) worst = r - k;
      }
    }
    check(worst == 1, "window rank data[c], ctrl[c..c+k-1] = k+1 for k<=4, PRPG_W=%d CHAINS=%d", w,
          chains);
  }
}

// Smallest d in 1..window with out_i(t) = out_j(t + d) over 256 ticks, by
// running the ring and comparing output sequences.
static int brute_separation(int w, int chains, const uint32_t *poly, int window) {
  int       outputs = 2 * chains, span = 256, ticks = span + window;
  uint8_t  *seq     = malloc((size_t)outputs * (size_t)ticks);
  uint32_t  ring[AMB_WIDE_WORDS] = {0};
  int       cells[2 * AMB_MAX_CHAINS][7], t = 0;
  for (int i = 0; i < w; i++) put(ring, i, (int)(rng() & 1));
  for (int j = 0; j < outputs; j++) t = amb_ps_taps(w, chains, j, cells[j]);
  for (int n = 0; n < ticks; n++) {
    for (int j = 0; j < outputs; j++) {
      int value = 0;
      for (int i = 0; i < t; i++) value ^= bit(ring, cells[j][i]);
      seq[(size_t)j * ticks + n] = (uint8_t)value;
    }
    amb_ring_step(w, poly, ring, NULL);
  }

  uint64_t *key = malloc(sizeof(uint64_t) * (size_t)outputs);
  for (int i = 0; i < outputs; i++) {
    key[i] = 0;
    for (int n = 0; n < 64; n++) key[i] = (key[i] << 1) | seq[(size_t)i * ticks + n];
  }
  int best = 0;
  for (int d = 1; d <= window && !best; d++)
    for (int j = 0; j < outputs && !best; j++) {
      uint64_t k = 0;
      for (int n = 0; n < 64; n++) k = (k << 1) | seq[(size_t)j * ticks + d + n];
      for (int i = 0; i < outputs && !best; i++) {
        if (i == j || key[i] != k) continue;
        if (!memcmp(seq + (size_t)i * ticks, seq + (size_t)j * ticks + d, (size_t)span)) best = d;
      }
    }
  free(seq);
  free(key);
  return best;
}

static void test_separation(void) {
  for (int b = 0; b < BUILDS; b++) {
    int      w = builds[b][0], chains = builds[b][1];
    uint32_t poly[AMB_WIDE_WORDS] = {0};
    int      first = -1, second = -1;
    amb_default_poly(w, poly);
    int sep = amb_ps_min_separation(w, chains, poly, 4096, &first, &second);
    if (sep > 0)
      check(sep > table_sep[b],
            "separation PRPG_W=%d CHAINS=%d default poly: measured %d (outputs %d, %d), SEP=%d", w,
            chains, sep, first, second, table_sep[b]);
    else
      check(sep == 0, "separation PRPG_W=%d CHAINS=%d default poly: none within 4096, SEP=%d", w,
            chains, table_sep[b]);
  }

  // the bound holds with any polynomial
  for (int trial = 0; trial < 4; trial++) {
    int      w                    = (trial & 1) ? 24 : 32;
    int      chains               = (trial & 2) ? 1024 : 64;
    uint32_t poly[AMB_WIDE_WORDS] = {(uint32_t)rng(), 0, 0, 0};
    int      sep_bound;
    put(poly, w - 1, 1);
    if (w < 32) poly[0] &= (1u << w) - 1u;
    amb_ps_params(w, chains, NULL, NULL, NULL, &sep_bound);
    int sep = amb_ps_min_separation(w, chains, poly, 4096, NULL, NULL);
    check(sep == 0 || sep > sep_bound,
          "separation PRPG_W=%d CHAINS=%d random poly %08x: measured %d, SEP=%d", w, chains,
          poly[0], sep, sep_bound);
  }

  // the functional search agrees with output sequences compared directly
  static const int cross[][2] = {{24, 1024}, {24, 256}, {32, 1024}};
  for (int b = 0; b < 3; b++) {
    uint32_t poly[AMB_WIDE_WORDS] = {0};
    amb_default_poly(cross[b][0], poly);
    int fast  = amb_ps_min_separation(cross[b][0], cross[b][1], poly, 64, NULL, NULL);
    int brute = brute_separation(cross[b][0], cross[b][1], poly, 64);
    check(fast == brute, "separation PRPG_W=%d CHAINS=%d within 64 ticks: %d, by sequences %d",
          cross[b][0], cross[b][1], fast, brute);
  }
}

// ----------------------------------------------------------------------------
// Space compactors
// ----------------------------------------------------------------------------

static void test_compactor_lists(void) {
  static const uint32_t list4[] = {7, 14, 13, 11, 1, 2, 4, 8};
  static const uint32_t list5[] = {7, 14, 28, 25, 19, 11, 22, 13, 26, 21, 31, 1, 2, 4, 8, 16};
  int                   ok      = 1;
  for (int c = 0; c < 8; c++) {
    uint32_t col[AMB_WIDE_WORDS] = {0};
    amb_compactor_column(4, 8, c, col);
    ok = ok && col[0] == list4[c];
  }
  for (int c = 0; c < 16; c++) {
    uint32_t col[AMB_WIDE_WORDS] = {0};
    amb_compactor_column(5, 16, c, col);
    ok = ok && col[0] == list5[c];
  }
  check(ok, "compactor column order for 4 and 5 outputs");
}

static void test_compactor_properties(void) {
  static const int chain_counts[] = {8, 9, 100, 256, 1024};
  uint32_t(*cols)[AMB_WIDE_WORDS] = malloc(sizeof(uint32_t) * AMB_WIDE_WORDS * AMB_MAX_CHAINS);

  // channel compactor
  for (int n = 1; n <= 16; n++) {
    int period = 1 << (n - 1), all = 1;
    for (int i = 0; i < 5; i++) {
      int chains = chain_counts[i], ok = 1;
      for (int c = 0; c < chains; c++) {
        memset(cols[c], 0, sizeof(cols[c]));
        amb_compactor_column(n, chains, c, cols[c]);
        ok = ok && (popcount(cols[c], 1) & 1) && cols[c][0] < (1u << n);
      }
      int distinct_span = chains <= period ? chains : period;
      for (int a = 0; a < distinct_span && ok; a++)
        for (int b = a + 1; b < distinct_span && ok; b++) ok = cols[a][0] != cols[b][0];
      for (int c = period; c < chains && ok; c++) ok = cols[c][0] == cols[c - period][0];
      all = all && ok;
    }
    check(all, "channel compactor n=%d, CHAINS 8 to 1024: odd weight, distinct up to %d chains, "
               "then repeating every %d", n, period, period);
  }

  // MISR compactor
  static const int widths[] = {16, 17, 64, 100, 128};
  for (int i = 0; i < 5; i++) {
    int n = widths[i], ok = 1;
    for (int c = 0; c < 1024; c++) {
      memset(cols[c], 0, sizeof(cols[c]));
      amb_compactor_column(n, 1024, c, cols[c]);
      ok = ok && (popcount(cols[c], AMB_WIDE_WORDS) & 1);
    }
    for (int a = 0; a < 1024 && ok; a++)
      for (int b = a + 1; b < 1024 && ok; b++) ok = memcmp(cols[a], cols[b], sizeof(cols[a])) != 0;
    check(ok, "MISR compactor MISR_W=%d CHAINS=1024: odd weight, distinct", n);
  }
  free(cols);
}

// ----------------------------------------------------------------------------
// Shaper toggle probability
// ----------------------------------------------------------------------------

static double toggle_rate(int k, int plain) {
  int h = new_model(256, 64, 64, 8, 8);
  write_random_seeds(h, 0, 1, 64);
  amb_model_reg_write(h, AMB_REG_MODE, (0xFFu << 16) | (plain ? AMB_MODE_PLAIN : 0));
  amb_model_reg_write(h, AMB_REG_LENGTH, 256);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 256);
  set_k(h, 8, k);
  if (amb_model_session_start(h) != 0) {
    amb_model_free(h);
    return -1.0;
  }

  uint32_t scan_in[AMB_CHAIN_WORDS], previous[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS];
  uint32_t out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS];
  uint64_t toggles = 0, samples = 0;
  for (int t = 0; t < 65536; t++) {
    if (amb_model_next_tick(h, scan_in, shift_en, info) != AMB_OK) break;
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
    if (t > 0) {
      for (int c = 0; c < 256; c++) {
        if (!bit(shift_en, c)) continue;
        toggles += bit(scan_in, c) != bit(previous, c);
        samples++;
      }
    }
    memcpy(previous, scan_in, sizeof(previous));
  }
  amb_model_free(h);
  return samples ? (double)toggles / (double)samples : -1.0;
}

static void test_toggle(void) {
  double plain = toggle_rate(1, 1);
  check(plain > 0.475 && plain < 0.525, "toggle probability plain mode: %.5f (target 0.5)", plain);
  for (int k = 1; k <= 4; k++) {
    double target = 0.5 / (double)(1 << k);
    double rate   = toggle_rate(k, 0);
    check(rate > 0.95 * target && rate < 1.05 * target,
          "toggle probability k=%d over 65536 ticks: %.5f (target %.5f, %+.2f%%)", k, rate,
          target, 100.0 * (rate - target) / target);
  }
}

// ----------------------------------------------------------------------------
// Shaper force and reseeding
// ----------------------------------------------------------------------------

static int data_output(int w, int chains, const uint32_t *ring, int c) {
  int cells[7], t = amb_ps_taps(w, chains, 2 * c, cells), value = 0;
  for (int i = 0; i < t; i++) value ^= bit(ring, cells[i]);
  return value;
}

// Shaper rule recomputed from the ring state before every tick, with a
// different k in each group and unequal groups.
static void test_shaper(void) {
  static const int firsts[] = {0, 1, 2, 9, 20, 21, 40, 50};
  int              chains = 60, w = 48, groups = 8;
  int              h      = new_model(chains, w, 32, groups, 4);
  for (int g = 1; g < groups; g++) amb_model_set_group_first(h, g, firsts[g]);
  write_random_seeds(h, 0, 1, w);
  amb_model_reg_write(h, AMB_REG_SHAPE, 0u | 1u << 3 | 2u << 6 | 3u << 9 | 4u << 12 | 4u << 15 |
                                            2u << 18 | 1u << 21);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 20);
  amb_model_reg_write(h, AMB_REG_HOLD, (5u << 16) | 12);
  amb_model_session_start(h);

  int cells[2 * AMB_MAX_CHAINS][7], t = 0;
  for (int j = 0; j < 2 * chains; j++) t = amb_ps_taps(w, chains, j, cells[j]);
  static const int k_of_group[] = {0, 1, 2, 3, 4, 4, 2, 1};

  uint32_t ring[AMB_WIDE_WORDS], scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS];
  uint32_t out[AMB_CHAIN_WORDS] = {0};
  uint8_t  si[AMB_MAX_CHAINS]   = {0};
  int      info[AMB_INFO_FIELDS], ok = 1, ticks = 0, changes = 0;
  while (1) {
    memset(ring, 0, sizeof(ring));
    amb_model_ring_state(h, ring);
    if (amb_model_next_tick(h, scan_in, shift_en, info) != AMB_OK) break;
    if (ticks == 0) {
      for (int c = 0; c < chains; c++) si[c] = (uint8_t)bit(scan_in, c);
    } else {
      uint8_t ctrl[AMB_MAX_CHAINS];
      for (int c = 0; c < chains; c++) {
        int value = 0;
        for (int i = 0; i < t; i++) value ^= bit(ring, cells[2 * c + 1][i]);
        ctrl[c] = (uint8_t)value;
      }
      for (int c = 0; c < chains; c++) {
        int g = 0;
        while (g + 1 < groups && firsts[g + 1] <= c) g++;
        int gate = 1;
        for (int i = 0; i < k_of_group[g]; i++) gate &= ctrl[(c + i) % chains];
        int data = 0;
        for (int i = 0; i < t; i++) data ^= bit(ring, cells[2 * c][i]);
        if (gate) {
          changes += si[c] != data;
          si[c] = (uint8_t)data;
        }
        ok = ok && bit(scan_in, c) == si[c];
      }
    }
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
    ticks++;
  }
  check(ok && changes > 0,
        "shaper rule with k = 0,1,2,3,4,4,2,1 in unequal groups over %d ticks (%d changes)", ticks,
        changes);
  amb_model_free(h);
}

static void test_reseed(void) {
  int chains = 16, w = 40;
  int h      = new_model(chains, w, 32, 4, 4);
  write_random_seeds(h, 100, 5, w);
  amb_model_reg_write(h, AMB_REG_SEED_BASE, 100);
  amb_model_reg_write(h, AMB_REG_LENGTH, 16);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (2u << 16) | 7);  // P = 14
  amb_model_reg_write(h, AMB_REG_RESEED, (5u << 16) | 3);
  set_k(h, 4, 4);
  amb_model_session_start(h);

  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS];
  int      seeds_ok = 1, data_ok = 1, seen = 0;
  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    int p = info[AMB_INFO_LOAD];
    if (info[AMB_INFO_FIRST]) {
      int expected = (p == 0) ? 0 : (p < 14 && p % 3 == 0) ? (p / 3) % 5 : -1;
      seeds_ok     = seeds_ok && info[AMB_INFO_SEED] == expected;
      if (expected >= 0) {
        if (p == 0) {
          uint32_t seed[AMB_WIDE_WORDS] = {0};
          for (int i = 0; i < w; i++) {
            uint32_t lane = amb_model_store_read_lane(h, 100 + i / 64, (i / 32) & 1);
            put(seed, i, (lane >> (i % 32)) & 1u);
          }
          for (int c = 0; c < chains; c++)
            data_ok = data_ok && bit(scan_in, c) == data_output(w, chains, seed, c);
        }
        seen++;
      }
    }
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
  }
  check(seeds_ok && seen == 1 + 4, "reseed schedule R=3 SEED_COUNT=5 P=14: seeds 0,1,2,3,4");
  check(data_ok, "first tick forced to the phase-shifter data of seed 0 at k=4");
  amb_model_free(h);

  // plain mode after a reseed: the load's first tick shows the seed's data
  h = new_model(chains, w, 32, 4, 4);
  write_random_seeds(h, 0, 2, w);
  amb_model_reg_write(h, AMB_REG_MODE, (0xFu << 16) | AMB_MODE_PLAIN);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 4);
  amb_model_reg_write(h, AMB_REG_RESEED, (2u << 16) | 2);
  amb_model_session_start(h);
  data_ok = 1;
  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    if (info[AMB_INFO_FIRST] && info[AMB_INFO_LOAD] == 2) {
      uint32_t seed[AMB_WIDE_WORDS] = {0};
      for (int i = 0; i < w; i++) {
        uint32_t lane = amb_model_store_read_lane(h, 1, (i / 32) & 1);
        put(seed, i, (lane >> (i % 32)) & 1u);
      }
      for (int c = 0; c < chains; c++)
        data_ok = data_ok && bit(scan_in, c) == data_output(w, chains, seed, c);
    }
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
  }
  check(data_ok, "plain mode: load 2 starts from seed 1");
  amb_model_free(h);
}

// ----------------------------------------------------------------------------
// Hold rotation and split loads
// ----------------------------------------------------------------------------

// Runs one session and checks rotation coverage, held counts and splits.
static int hold_session(int chains, int hold, int stride, int *coverage_ok, int *split_ok) {
  int h = new_model(chains, 24, 16, 1, 1);
  write_random_seeds(h, 0, 1, 24);
  int loads = 2 * chains + 2;
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | (uint32_t)loads);
  amb_model_reg_write(h, AMB_REG_HOLD, ((uint32_t)stride << 16) | (uint32_t)hold);
  if (amb_model_session_start(h) != 0) {
    amb_model_free(h);
    return 0;
  }

  uint8_t *observed = calloc((size_t)(loads + 1) * (size_t)chains, 1);
  int     *shifts   = calloc((size_t)(loads + 1) * (size_t)chains, sizeof(int));
  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], slice[AMB_CHAIN_WORDS];
  uint32_t ones[AMB_CHAIN_WORDS];
  int      info[AMB_INFO_FIELDS];
  int      held_ok = 1;
  memset(ones, 0xFF, sizeof(ones));
  *split_ok = 1;

  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    int p       = info[AMB_INFO_LOAD];
    int shifted = popcount(shift_en, (chains + 31) / 32);
    for (int c = 0; c < chains; c++) shifts[p * chains + c] += bit(shift_en, c);
    if (p >= 1 && p <= loads - 1) held_ok = held_ok && info[AMB_INFO_HELD] == hold;
    if (hold > 0 && (p == 0 || p == loads)) *split_ok = *split_ok && shifted <= chains - hold;
    if (info[AMB_INFO_OBSERVE]) {
      amb_model_observe(h, ones, NULL);
      amb_model_last_slice(h, slice);
      for (int c = 0; c < chains; c++)
        if (bit(slice, c)) observed[p * chains + c] = 1;
    }
  }

  // split loads shift every chain exactly L ticks, other loads L or none
  for (int p = 0; p <= loads; p++)
    for (int c = 0; c < chains; c++) {
      int n = shifts[p * chains + c];
      if ((p == 0 || p == loads) && n != 16) *split_ok = 0;
      if (n != 0 && n != 16) *split_ok = 0;
    }

  // every chain observed within any CHAINS consecutive loads in 1..P-1
  *coverage_ok = held_ok;
  for (int start = 1; start + chains - 1 <= loads - 1; start++)
    for (int c = 0; c < chains; c++) {
      int seen = 0;
      for (int p = start; p < start + chains; p++) seen |= observed[p * chains + c];
      if (!seen) *coverage_ok = 0;
    }

  free(observed);
  free(shifts);
  amb_model_free(h);
  return 1;
}

static void test_hold(void) {
  static const int small[] = {8, 9, 10, 13};
  for (int i = 0; i < 4; i++) {
    int chains = small[i], all_cover = 1, all_split = 1, runs = 0;
    for (int hold = 0; hold <= chains / 2; hold++)
      for (int stride = 1; stride < chains; stride++) {
        int cover, split;
        if (!hold_session(chains, hold, stride, &cover, &split)) all_cover = 0;
        all_cover &= cover;
        all_split &= split;
        runs++;
      }
    check(all_cover, "hold rotation CHAINS=%d, every HOLD and STRIDE (%d runs): held count, coverage",
          chains, runs);
    check(all_split, "split loads CHAINS=%d: passes complementary, at most CHAINS-HOLD shifting",
          chains);
  }

  static const int strides[] = {1, 3, 64, 128, 255};
  static const int holds[]   = {128, 51};
  for (int i = 0; i < 2; i++)
    for (int s = 0; s < 5; s++) {
      int cover, split;
      hold_session(256, holds[i], strides[s], &cover, &split);
      check(cover && split, "hold rotation CHAINS=256 HOLD=%d STRIDE=%d: coverage, splits",
            holds[i], strides[s]);
    }
}

// ----------------------------------------------------------------------------
// Masks, drop vector and MISR
// ----------------------------------------------------------------------------

static void test_masks(void) {
  int chains = 70;
  int h      = new_model(chains, 32, 16, 2, 4);
  write_random_seeds(h, 0, 1, 32);

  // static mask on chains 3 and 65, pattern 2 masks chains 0 and 4 (held set)
  amb_model_store_write(h, 10, 1u << 3, 0);
  amb_model_store_write(h, 11, 1u << 1, 0);
  amb_model_store_write(h, 20, 1, 0);
  amb_model_store_write(h, 21, 0, 0x2);
  amb_model_store_write(h, 22, 0, 0);
  amb_model_store_write(h, 23, 2, 0);
  amb_model_store_write(h, 24, 0x11, 0);
  amb_model_store_write(h, 25, 0, 0);
  amb_model_reg_write(h, AMB_REG_MODE,
                      (0x3u << 16) | AMB_MODE_STATIC_MASK | AMB_MODE_PATTERN_MASK);
  amb_model_reg_write(h, AMB_REG_SMASK_BASE, 10);
  amb_model_reg_write(h, AMB_REG_PMASK_BASE, 20);
  amb_model_reg_write(h, AMB_REG_PMASK_COUNT, 2);
  amb_model_reg_write(h, AMB_REG_HOLD, (1u << 16) | 8);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 6);
  amb_model_reg_write(h, AMB_REG_GOLD_BASE, 100);
  if (!check(amb_model_session_start(h) == 0, "mask session configuration accepted")) return;

  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], slice[AMB_CHAIN_WORDS];
  uint32_t ones[AMB_CHAIN_WORDS];
  int      info[AMB_INFO_FIELDS];
  int      ok = 1, load3_seen = 0;
  memset(ones, 0xFF, sizeof(ones));
  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    int p = info[AMB_INFO_LOAD];
    if (!info[AMB_INFO_OBSERVE]) continue;
    amb_model_observe(h, ones, NULL);
    amb_model_last_slice(h, slice);
    for (int c = 0; c < chains; c++) {
      int masked = c == 3 || c == 65 || (p == 2 && c == 33) || (p == 3 && (c == 0 || c == 4));
      int expect = bit(shift_en, c) && !masked;
      ok         = ok && bit(slice, c) == expect;
    }
    if (p == 3) {
      // csr(3) is chains 2 to 9, and masked chains 3 and 4 shift
      load3_seen = 1;
      ok         = ok && bit(shift_en, 3) && bit(shift_en, 4) && !bit(shift_en, 2);
      ok         = ok && !bit(shift_en, 5) && !bit(shift_en, 9) && bit(shift_en, 10);
      ok         = ok && info[AMB_INFO_HELD] == 6;
    }
  }
  check(ok && load3_seen, "drop vector: static mask, per-pattern mask, held chains, mask unholds");
  amb_model_free(h);
}

static void test_observation(void) {
  // Responses of dropped chains must never change a signature.
  int chains = 100, w = 48, v = 24;
  int sig_a[8][4], sig_b[8][4];
  for (int run = 0; run < 2; run++) {
    int h = new_model(chains, w, v, 3, 5);
    rng_state = 0x1234567ull;
    write_random_seeds(h, 0, 4, w);
    amb_model_store_write(h, 50, 0x00F000F0u, 0x1u);
    amb_model_store_write(h, 51, 0x8u, 0);
    amb_model_reg_write(h, AMB_REG_MODE, (0x7u << 16) | AMB_MODE_STATIC_MASK);
    amb_model_reg_write(h, AMB_REG_SMASK_BASE, 50);
    amb_model_reg_write(h, AMB_REG_HOLD, (7u << 16) | 30);
    amb_model_reg_write(h, AMB_REG_PATTERNS, (4u << 16) | 5);
    amb_model_reg_write(h, AMB_REG_RESEED, (4u << 16) | 6);
    amb_model_reg_write(h, AMB_REG_GOLD_BASE, 200);
    set_k(h, 3, 2);
    amb_model_session_start(h);

    uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS];
    int      info[AMB_INFO_FIELDS];
    uint64_t response = 0x9E3779B97F4A7C15ull;
    while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
      memset(out, 0, sizeof(out));
      for (int c = 0; c < chains; c++) {
        response = response * 6364136223846793005ull + 1442695040888963407ull;
        int masked = (c >= 4 && c <= 7) || (c >= 20 && c <= 23) || c == 32 || c == 67;
        int value  = (int)(response >> 63);
        if (!bit(shift_en, c) || masked) value = run ? !value : 0;
        put(out, c, value);
      }
      if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
    }
    for (int k = 0; k < 4; k++) {
      uint32_t sig[AMB_WIDE_WORDS] = {0};
      amb_model_signature(h, k, sig);
      for (int i = 0; i < 4; i++) (run ? sig_b : sig_a)[k][i] = (int)sig[i];
    }
    amb_model_free(h);
  }
  check(memcmp(sig_a, sig_b, sizeof(int) * 16) == 0 && (sig_a[0][0] | sig_a[1][0]) != 0,
        "held, masked and other-pass chains never reach the MISR");
}

// Runs a session with responses from a fixed generator and checks the MISR
// against one computed here from the observed slices.
static int interval_run(int h, int chains, int v, int ilen, uint64_t seed,
                        uint32_t expected[][AMB_WIDE_WORDS], int *ends_ok) {
  uint32_t poly[AMB_WIDE_WORDS] = {0}, misr[AMB_WIDE_WORDS] = {0};
  uint32_t cols[64][AMB_WIDE_WORDS];
  amb_default_poly(v, poly);
  for (int c = 0; c < chains; c++) {
    memset(cols[c], 0, sizeof(cols[c]));
    amb_compactor_column(v, chains, c, cols[c]);
  }

  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS];
  uint32_t slice[AMB_CHAIN_WORDS];
  int      info[AMB_INFO_FIELDS];
  int      slices = 0;
  *ends_ok        = 1;
  amb_model_session_start(h);
  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    seed   = seed * 6364136223846793005ull + 1442695040888963407ull;
    out[0] = (uint32_t)(seed >> 32);
    seed   = seed * 6364136223846793005ull + 1442695040888963407ull;
    out[1] = (uint32_t)(seed >> 32);
    if (!info[AMB_INFO_OBSERVE]) continue;
    amb_model_observe(h, out, NULL);
    amb_model_last_slice(h, slice);
    uint32_t x[AMB_WIDE_WORDS] = {0};
    for (int c = 0; c < chains; c++)
      if (bit(slice, c))
        for (int i = 0; i < AMB_WIDE_WORDS; i++) x[i] ^= cols[c][i];
    amb_misr_step(v, poly, misr, x);
    slices++;
    int p        = info[AMB_INFO_LOAD];
    int want_end = info[AMB_INFO_LAST] && p % ilen == 0;
    *ends_ok     = *ends_ok && info[AMB_INFO_INTERVAL_END] == want_end &&
               info[AMB_INFO_INTERVAL] == (p - 1) / ilen;
    if (want_end) {
      memcpy(expected[(p - 1) / ilen], misr, sizeof(misr));
      memset(misr, 0, sizeof(misr));
    }
  }
  return slices;
}

static void test_intervals(void) {
  int chains = 40, w = 32, v = 40, intervals = 5, ilen = 3;
  int h = new_model(chains, w, v, 2, 3);
  write_random_seeds(h, 0, 2, w);
  amb_model_reg_write(h, AMB_REG_PATTERNS, ((uint32_t)intervals << 16) | (uint32_t)ilen);
  amb_model_reg_write(h, AMB_REG_HOLD, (3u << 16) | 4);
  amb_model_reg_write(h, AMB_REG_GOLD_BASE, 300);
  amb_model_reg_write(h, AMB_REG_DUMP_BASE, 400);
  amb_model_reg_write(h, AMB_REG_RESEED, (2u << 16) | 3);
  amb_model_reg_write(h, AMB_REG_MODE, (0x3u << 16) | AMB_MODE_DUMP);

  uint32_t expected[8][AMB_WIDE_WORDS];
  int      ends_ok, sig_ok = 1;
  int      slices = interval_run(h, chains, v, ilen, 99, expected, &ends_ok);
  for (int k = 0; k < intervals; k++) {
    uint32_t sig[AMB_WIDE_WORDS] = {0};
    sig_ok = sig_ok && amb_model_signature(h, k, sig) == 0 && memcmp(sig, expected[k], 8) == 0;
    uint32_t lo = amb_model_store_read_lane(h, 400 + k, 0);
    uint32_t hi = amb_model_store_read_lane(h, 400 + k, 1);
    sig_ok      = sig_ok && lo == sig[0] && hi == (sig[1] & 0xFFu);
  }
  check(ends_ok && amb_model_intervals_done(h) == intervals,
        "interval ends at the last tick of loads k*I, %d intervals", intervals);
  check(sig_ok && slices == intervals * ilen * 16 + 16,
        "signatures match an independent MISR and the dump region (%d slices)", slices);
  check(amb_model_fail_interval(h) == 0 && amb_model_golden_match(h, 0) == 0,
        "zero goldens fail from interval 0");

  // goldens from the dump with one bit flipped in interval 3
  for (int k = 0; k < intervals; k++) {
    uint32_t sig[AMB_WIDE_WORDS] = {0};
    amb_model_signature(h, k, sig);
    amb_model_store_write(h, 300 + k, sig[0] ^ (k == 3 ? 0x100u : 0), sig[1]);
  }
  interval_run(h, chains, v, ilen, 99, expected, &ends_ok);
  int ok = amb_model_fail_interval(h) == 3;
  for (int k = 0; k < intervals; k++) ok = ok && amb_model_golden_match(h, k) == (k != 3);
  check(ok, "the same responses match every golden but the altered interval 3");

  // other responses
  interval_run(h, chains, v, ilen, 100, expected, &ends_ok);
  ok = amb_model_golden_match(h, 0) == 0;
  check(ok, "other responses mismatch interval 0");

  // signature words for SIG_UNLOAD, CHANNELS bits each, LSBs first
  uint32_t sig[AMB_WIDE_WORDS] = {0};
  amb_model_signature(h, 0, sig);
  int words_ok = amb_model_sig_words(h) == 14;
  for (int i = 0; i < 14; i++) {
    uint32_t word = amb_model_sig_word(h, 0, i), want = 0;
    for (int b = 0; b < 3; b++)
      if (3 * i + b < v) want |= (uint32_t)bit(sig, 3 * i + b) << b;
    words_ok = words_ok && word == want;
  }
  check(words_ok, "signature unload words, 14 words of 3 bits for MISR_W=40");
  amb_model_free(h);
}

// ----------------------------------------------------------------------------
// Top-up
// ----------------------------------------------------------------------------

static int topup_model(int chains, int w, int channels, int active, int length) {
  int h = new_model(chains, w, 32, 2, channels);
  amb_model_reg_write(h, AMB_REG_MODE, (0x3u << 16) | AMB_MODE_TOPUP);
  amb_model_reg_write(h, AMB_REG_TOPUP, (uint32_t)active);
  amb_model_reg_write(h, AMB_REG_LENGTH, (uint32_t)length);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 1);
  return h;
}

// Loads one pattern with the solved words and checks every care bit.
static int load_cube(int h, int chains, int words, const int *ticks, const int *cells,
                     const int *values, int count) {
  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS];
  if (amb_model_session_start(h) != 0) return 0;
  uint8_t *seen = calloc((size_t)AMB_MAX_LEN * (size_t)chains, 1);
  for (int i = 0; i < words; i++) amb_model_chan_push(h, amb_model_cube_word(h, i));
  for (int i = 0; i < words; i++) amb_model_chan_push(h, 0);
  while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
    if (info[AMB_INFO_LOAD] == 0)
      for (int c = 0; c < chains; c++) seen[info[AMB_INFO_TICK] * chains + c] = (uint8_t)bit(scan_in, c);
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
  }
  int ok = amb_model_chan_consumed(h) == 2 * words - amb_model_warmup(h);
  for (int i = 0; i < count; i++) ok = ok && seen[ticks[i] * chains + cells[i]] == values[i];
  free(seen);
  return ok;
}

// Random cubes of `care` bits. Returns the number encoded, and in *loaded
// the number that loaded every care bit when run through the session.
static int cube_trials(int h, int chains, int length, int words, int care, int cubes,
                       int *loaded) {
  int     *ticks  = malloc(sizeof(int) * (size_t)care);
  int     *cells  = malloc(sizeof(int) * (size_t)care);
  int     *values = malloc(sizeof(int) * (size_t)care);
  uint8_t *used   = malloc((size_t)chains * (size_t)length);
  int      encoded = 0;
  *loaded          = 0;
  for (int n = 0; n < cubes; n++) {
    memset(used, 0, (size_t)chains * (size_t)length);
    amb_model_cube_clear(h);
    for (int i = 0; i < care; i++) {
      int cell;
      do cell = (int)(rng() % (uint64_t)(chains * length));
      while (used[cell]);
      used[cell] = 1;
      ticks[i]   = cell / chains;
      cells[i]   = cell % chains;
      values[i]  = (int)(rng() & 1);
      amb_model_cube_set(h, ticks[i], cells[i], values[i]);
    }
    if (amb_model_cube_solve(h) == 1) {
      encoded++;
      *loaded += load_cube(h, chains, words, ticks, cells, values, care);
    }
  }
  free(ticks);
  free(cells);
  free(values);
  free(used);
  return encoded;
}

// Encodability by elimination on the scan-in matrix of the simulated load,
// one column per injected bit, against the solver.
static void topup_matrix_check(int chains, int w, int channels, int length) {
  int h      = topup_model(chains, w, channels, channels, length);
  int words  = amb_model_words_per_load(h);
  int vars   = words * channels, cells = chains * length;
  uint8_t *matrix = calloc((size_t)cells * (size_t)vars, 1);

  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS];
  for (int v = 0; v < vars; v++) {
    amb_model_session_start(h);
    for (int i = 0; i < 2 * words; i++)
      amb_model_chan_push(h, i == v / channels ? 1u << (v % channels) : 0u);
    while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
      if (info[AMB_INFO_LOAD] == 0)
        for (int c = 0; c < chains; c++)
          matrix[(size_t)(info[AMB_INFO_TICK] * chains + c) * vars + v] = (uint8_t)bit(scan_in, c);
      if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
    }
  }

  int      agree = 0, encodable = 0, cubes = 40;
  int     *rows  = malloc(sizeof(int) * (size_t)cells);
  uint8_t *aug   = malloc((size_t)cells * (size_t)(vars + 1));
  uint8_t *used  = malloc((size_t)cells);
  for (int n = 0; n < cubes; n++) {
    // half the cubes below the rank, half near or above it
    int care = (n % 2) ? vars / 10 + (n % 8) * vars / 20 : 9 * vars / 10 + (n % 8) * vars / 40;
    memset(used, 0, (size_t)cells);
    amb_model_cube_clear(h);
    for (int i = 0; i < care; i++) {
      int cell;
      do cell = (int)(rng() % (uint64_t)cells);
      while (used[cell]);
      used[cell] = 1;
      rows[i]    = cell;
      int value  = (int)(rng() & 1);
      amb_model_cube_set(h, cell / chains, cell % chains, value);
      memcpy(aug + (size_t)i * (vars + 1), matrix + (size_t)cell * vars, (size_t)vars);
      aug[(size_t)i * (vars + 1) + vars] = (uint8_t)value;
    }
    int rank = 0, consistent = 1;
    for (int col = 0; col < vars && rank < care; col++) {
      int pivot = -1;
      for (int i = rank; i < care && pivot < 0; i++)
        if (aug[(size_t)i * (vars + 1) + col]) pivot = i;
      if (pivot < 0) continue;
      for (int k = 0; k <= vars; k++) {
        uint8_t t                            = aug[(size_t)pivot * (vars + 1) + k];
        aug[(size_t)pivot * (vars + 1) + k]  = aug[(size_t)rank * (vars + 1) + k];
        aug[(size_t)rank * (vars + 1) + k]   = t;
      }
      for (int i = 0; i < care; i++)
        if (i != rank && aug[(size_t)i * (vars + 1) + col])
          for (int k = col; k <= vars; k++)
            aug[(size_t)i * (vars + 1) + k] ^= aug[(size_t)rank * (vars + 1) + k];
      rank++;
    }
    for (int i = rank; i < care; i++)
      if (aug[(size_t)i * (vars + 1) + vars]) consistent = 0;
    agree += consistent == (amb_model_cube_solve(h) == 1);
    encodable += consistent;
  }

  // rank of the whole scan-in matrix, the most care bits a load can encode
  int rank = 0;
  for (int col = 0; col < vars; col++) {
    int pivot = -1;
    for (int i = rank; i < cells && pivot < 0; i++)
      if (matrix[(size_t)i * vars + col]) pivot = i;
    if (pivot < 0) continue;
    for (int k = 0; k < vars; k++) {
      uint8_t t                         = matrix[(size_t)pivot * vars + k];
      matrix[(size_t)pivot * vars + k]  = matrix[(size_t)rank * vars + k];
      matrix[(size_t)rank * vars + k]   = t;
    }
    for (int i = rank + 1; i < cells; i++)
      if (matrix[(size_t)i * vars + col])
        for (int k = col; k < vars; k++) matrix[(size_t)i * vars + k] ^= matrix[(size_t)rank * vars + k];
    rank++;
  }
  check(agree == cubes && encodable > 0 && encodable < cubes,
        "top-up solver agrees with the simulated scan-in matrix on %d cubes (%d encodable)", cubes,
        encodable);
  printf("INFO top-up CHAINS=%d PRPG_W=%d C=%d L=%d: scan-in rank %d of %d injected bits\n",
         chains, w, channels, length, rank, vars);
  free(matrix);
  free(rows);
  free(aug);
  free(used);
  amb_model_free(h);
}

// Top-up scan-in against a separate ring simulation from the channel words.
// Even chains load the top-up data bit, odd chains its running XOR since the
// start of the load.
static int topup_data_bit(int w, int chains, const uint32_t *ring, int c) {
  int span, upper, stride, cells[7], value = 0;
  amb_topup_params(w, chains, &span, &upper, NULL, &stride);
  int outputs[3] = {2 * c, 2 * c + 1, 2 * ((c + 1) % chains) + 1};
  for (int o = 0; o < 3; o++) {
    int t = amb_ps_taps(w, chains, outputs[o], cells);
    for (int i = 0; i < t; i++) value ^= bit(ring, cells[i]);
  }
  if (upper >= 1) value ^= bit(ring, span + 1 + c % upper);
  if (upper >= 2) value ^= bit(ring, span + 1 + (c + stride) % upper);
  return value;
}

// Channel ch of C injects at V - 1 - floor(ch*V/C)
static int spread_cell(int w, int chains, int active, int ch) {
  int visible;
  amb_topup_params(w, chains, NULL, NULL, &visible, NULL);
  return visible - 1 - ch * visible / active;
}

static void test_topup_scan_in(void) {
  static const int builds[][5] = {
      // chains, PRPG_W, CHANNELS, active C, L
      {25, 40, 4, 3, 20}, {24, 24, 8, 8, 16}, {128, 32, 8, 3, 16}, {48, 24, 8, 5, 16},
      {128, 64, 3, 3, 16},
  };
  for (int b = 0; b < (int)(sizeof(builds) / sizeof(builds[0])); b++) {
    int chains = builds[b][0], w = builds[b][1], channels = builds[b][2], active = builds[b][3];
    int length = builds[b][4], loads = 3;
    int h      = topup_model(chains, w, channels, active, length);
    amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | (uint32_t)(loads - 1));
    amb_model_session_start(h);

    int      warmup = amb_model_warmup(h), words = (loads - 1) * (warmup + length) + length;
    uint32_t poly[AMB_WIDE_WORDS] = {0};
    amb_default_poly(w, poly);
    uint32_t *stream = malloc(sizeof(uint32_t) * (size_t)words);
    for (int i = 0; i < words; i++) {
      stream[i] = (uint32_t)rng() & ((1u << active) - 1u);
      amb_model_chan_push(h, stream[i]);
    }

    uint32_t ring[AMB_WIDE_WORDS], inject[AMB_WIDE_WORDS], scan_in[AMB_CHAIN_WORDS];
    uint32_t shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
    uint8_t  si[AMB_MAX_CHAINS];
    int      info[AMB_INFO_FIELDS], next = 0, ok = 1, ticks = 0, odd_changes = 0;
    while (amb_model_next_tick(h, scan_in, shift_en, info) == AMB_OK) {
      if (info[AMB_INFO_FIRST]) {
        memset(ring, 0, sizeof(ring));
        memset(si, 0, sizeof(si));
        for (int i = 0; i < info[AMB_INFO_WARMUP]; i++) {
          memset(inject, 0, sizeof(inject));
          for (int ch = 0; ch < active; ch++)
            if ((stream[next] >> ch) & 1u) put(inject, spread_cell(w, chains, active, ch), 1);
          amb_ring_step(w, poly, ring, inject);
          next++;
        }
      }
      for (int c = 0; c < chains; c++) {
        int data = topup_data_bit(w, chains, ring, c);
        if (c & 1) {
          odd_changes += data;
          si[c] ^= (uint8_t)data;
        } else {
          si[c] = (uint8_t)data;
        }
        ok = ok && bit(scan_in, c) == si[c];
      }
      memset(inject, 0, sizeof(inject));
      for (int ch = 0; ch < active; ch++)
        if ((stream[next] >> ch) & 1u) put(inject, spread_cell(w, chains, active, ch), 1);
      amb_ring_step(w, poly, ring, inject);
      next++;
      if (info[AMB_INFO_OBSERVE]) amb_model_observe(h, out, NULL);
      ticks++;
    }
    check(ok && next == words && odd_changes > 0,
          "top-up scan-in rule at CHAINS=%d PRPG_W=%d C=%d over %d loads (%d ticks, %d words)",
          chains, w, active, loads, ticks, next);
    free(stream);
    amb_model_free(h);
  }
}

// Injector cells of every C: distinct, inside the span, evenly spaced, and
// the warm-up fills every visible cell from one or two channels
static void test_topup_injectors(void) {
  static const int builds[][3] = {
      // chains, PRPG_W, CHANNELS
      {128, 64, 3}, {256, 128, 16}, {8, 24, 8}, {128, 32, 16}, {48, 24, 8}, {1024, 128, 16},
  };
  for (int b = 0; b < (int)(sizeof(builds) / sizeof(builds[0])); b++) {
    int chains = builds[b][0], w = builds[b][1], channels = builds[b][2], visible, ok = 1;
    int limit = channels < w - 16 ? channels : w - 16;
    ok        = amb_topup_params(w, chains, NULL, NULL, &visible, NULL) == 0;
    for (int active = 1; ok && active <= limit; active++) {
      int h = topup_model(chains, w, channels, active, 16);
      int warmup = amb_model_warmup(h), cells[AMB_MAX_CHANNELS];
      for (int ch = 0; ch < active; ch++) {
        cells[ch] = amb_model_inject_cell(h, ch);
        ok        = ok && cells[ch] == spread_cell(w, chains, active, ch);
        ok        = ok && cells[ch] >= 0 && cells[ch] < visible;
        for (int other = 0; other < ch; other++) ok = ok && cells[other] > cells[ch];
      }
      ok = ok && amb_model_inject_cell(h, active) < 0;

      // a bit injected in warm-up tick i sits i cells below its injector by
      // the end of the warm-up, so the cells covered are ranges below each one
      for (int cell = 0; cell < visible && ok; cell++) {
        int hits = 0;
        for (int ch = 0; ch < active; ch++)
          hits += cells[ch] >= cell && cells[ch] - cell < warmup;
        ok = hits >= 1 && hits <= 2;
      }
      amb_model_free(h);
    }
    check(ok, "top-up injectors CHAINS=%d PRPG_W=%d CHANNELS=%d: every C up to %d spaced over V=%d",
          chains, w, channels, limit, visible);
  }
}

static void test_topup(void) {
  static const int cases[][5] = {
      // chains, PRPG_W, CHANNELS, active C, L
      {256, 64, 8, 8, 16},    {256, 64, 8, 8, 128}, {1024, 24, 16, 8, 16},
      {8, 24, 1, 1, 64},      {1024, 128, 16, 16, 32}, {8, 128, 4, 4, 32},
      {256, 64, 16, 2, 32},   {32, 32, 16, 16, 32},    {128, 64, 3, 3, 16},
      {256, 128, 3, 3, 16},   {64, 128, 16, 3, 16},    {256, 128, 16, 5, 16},
      {128, 32, 8, 8, 16},    {768, 64, 16, 7, 16},    {48, 24, 8, 5, 16},
  };
  for (int t = 0; t < (int)(sizeof(cases) / sizeof(cases[0])); t++) {
    int chains = cases[t][0], w = cases[t][1], channels = cases[t][2], active = cases[t][3];
    int length   = cases[t][4];
    int h        = topup_model(chains, w, channels, active, length);
    int words    = amb_model_words_per_load(h);
    int injected = active * words;
    int care80   = (int)(0.8 * injected);
    int care10   = (int)(0.1 * injected);
    int loaded;

    int encoded = cube_trials(h, chains, length, words, care80, 100, &loaded);
    check(encoded >= 95 && loaded == encoded,
          "top-up CHAINS=%d PRPG_W=%d C=%d L=%d: %d care bits (80%% of %d injected), "
          "%d/100 encoded (target 95)",
          chains, w, active, length, care80, injected, encoded);
    encoded = cube_trials(h, chains, length, words, care10, 100, &loaded);
    check(encoded > 0 && loaded == encoded,
          "top-up CHAINS=%d PRPG_W=%d: %d/%d cubes of %d care bits encoded and loaded", chains, w,
          loaded, encoded, care10);
    amb_model_free(h);
  }
  topup_matrix_check(32, 64, 8, 64);
  topup_matrix_check(8, 128, 1, 16);
  topup_matrix_check(128, 64, 3, 16);
  test_topup_injectors();
  test_topup_scan_in();

  // a contradictory cube never encodes
  int h = topup_model(32, 64, 8, 8, 64);
  amb_model_cube_clear(h);
  amb_model_cube_set(h, 5, 3, 0);
  amb_model_cube_set(h, 5, 3, 1);
  check(amb_model_cube_solve(h) == 0, "top-up cube with a contradiction is refused");

  // more care bits than injected bits cannot all encode
  int over = 0;
  for (int n = 0; n < 20; n++) {
    amb_model_cube_clear(h);
    for (int tick = 0; tick < 64; tick++)
      for (int c = 0; c < 32; c++) amb_model_cube_set(h, tick, c, (int)(rng() & 1));
    over += amb_model_cube_solve(h) == 1;
  }
  check(over == 0, "top-up cubes of 2048 care bits over 576 injected bits: %d/20 encoded", over);
  amb_model_free(h);

  // store stream gives the same scan-in as the pins
  int w = 64, chains = 32;
  int ha = topup_model(chains, w, 8, 5, 20), hb = topup_model(chains, w, 8, 5, 20);
  amb_model_reg_write(ha, AMB_REG_PATTERNS, (1u << 16) | 3);
  amb_model_reg_write(hb, AMB_REG_PATTERNS, (1u << 16) | 3);
  amb_model_reg_write(hb, AMB_REG_MODE, (0x3u << 16) | AMB_MODE_TOPUP | AMB_MODE_STREAM_STORE);
  amb_model_reg_write(hb, AMB_REG_STREAM_BASE, 7);
  amb_model_reg_write(hb, AMB_REG_STREAM_WORDS, 9);
  uint64_t stream[9];
  for (int i = 0; i < 9; i++) {
    stream[i] = rng();
    amb_model_store_write(hb, 7 + i, (uint32_t)stream[i], (uint32_t)(stream[i] >> 32));
  }
  amb_model_session_start(ha);
  amb_model_session_start(hb);
  int words = 4 * amb_model_words_per_load(ha), per_word = 64 / 5;
  for (int i = 0; i < words; i++)
    amb_model_chan_push(ha, (uint32_t)(stream[(i / per_word) % 9] >> (5 * (i % per_word))) & 0x1F);
  uint32_t a_in[AMB_CHAIN_WORDS], b_in[AMB_CHAIN_WORDS], en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS], same = 1, ticks = 0, status;
  while ((status = amb_model_next_tick(ha, a_in, en, info)) == AMB_OK) {
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(ha, out, NULL);
    same = same && amb_model_next_tick(hb, b_in, en, info) == AMB_OK && !memcmp(a_in, b_in, 4);
    if (info[AMB_INFO_OBSERVE]) amb_model_observe(hb, out, NULL);
    ticks++;
  }
  check(same && ticks == 80 && status == AMB_END &&
            amb_model_chan_consumed(hb) == words - amb_model_warmup(hb),
        "top-up store stream equals the same words from the pins (%d ticks)", ticks);

  // running out of pin words stops the session with a stream error
  int warm = amb_model_warmup(ha);
  amb_model_session_start(ha);
  for (int i = 0; i < warm / 2; i++) amb_model_chan_push(ha, 1);
  int stalled = amb_model_next_tick(ha, a_in, en, info) == AMB_ERR_STREAM;
  for (int i = warm / 2; i < warm; i++) amb_model_chan_push(ha, 1);
  stalled = stalled && amb_model_next_tick(ha, a_in, en, info) == AMB_ERR_STREAM;
  amb_model_chan_push(ha, 1);
  stalled = stalled && amb_model_next_tick(ha, a_in, en, info) == AMB_OK &&
            amb_model_chan_consumed(ha) == warm + 1;
  check(stalled, "top-up waits for channel words in warm-up and in the load");
  amb_model_free(ha);
  amb_model_free(hb);
}

// ----------------------------------------------------------------------------
// Configuration check
// ----------------------------------------------------------------------------

static void test_config(void) {
  struct {
    int      addr, code;
    uint32_t data;
    int      addr2;
    uint32_t data2;
    int      addr3;
    uint32_t data3;
  } cases[] = {
      {AMB_REG_LENGTH, 0, 15, 0, 0, 0, 0},
      {AMB_REG_LENGTH, 0, 513, 0, 0, 0, 0},
      {AMB_REG_HOLD, 1, (1u << 16) | 129, 0, 0, 0, 0},
      {AMB_REG_HOLD, 2, 5, 0, 0, 0, 0},
      {AMB_REG_HOLD, 2, (256u << 16) | 5, 0, 0, 0, 0},
      {AMB_REG_SHAPE, 3, 5u << 21, 0, 0, 0, 0},
      {AMB_REG_PATTERNS, 4, 1u << 16, 0, 0, 0, 0},
      {AMB_REG_PATTERNS, 5, (65u << 16) | 1, 0, 0, 0, 0},
      {AMB_REG_RESEED, 6, 0, 0, 0, 0, 0},
      {AMB_REG_RESEED, 7, 2u << 16, AMB_REG_SEED_BASE, 4095, 0, 0},
      {AMB_REG_PATTERNS, 8, (64u << 16) | 1, AMB_REG_GOLD_BASE, 4033, 0, 0},
      {AMB_REG_MODE, 9, (1u << 16) | AMB_MODE_DUMP, AMB_REG_DUMP_BASE, 4040, AMB_REG_PATTERNS, (64u << 16) | 1},
      {AMB_REG_MODE, 10, (1u << 16) | AMB_MODE_STATIC_MASK, AMB_REG_SMASK_BASE, 4093, 0, 0},
      {AMB_REG_MODE, 11, (1u << 16) | AMB_MODE_PATTERN_MASK, AMB_REG_PMASK_COUNT, 820, 0, 0},
      {AMB_REG_CAPTURE, 12, 0x110, 0, 0, 0, 0},
      {AMB_REG_MODE, 13, 0, 0, 0, 0, 0},
      {AMB_REG_POLY0 + 4, 14, 0x7FFFFFFF, 0, 0, 0, 0},
  };
  int all = 1;
  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    int h = amb_model_new(256, 512, 64, 64, 8, 8, 64, 64, 4096);
    amb_model_reg_write(h, cases[i].addr, cases[i].data);
    if (cases[i].addr2) amb_model_reg_write(h, cases[i].addr2, cases[i].data2);
    if (cases[i].addr3) amb_model_reg_write(h, cases[i].addr3, cases[i].data3);
    int code = amb_model_config_check(h);
    if (code != cases[i].code) {
      printf("  register %03x = %08x gives check %d, expected %d\n", cases[i].addr, cases[i].data,
             code, cases[i].code);
      all = 0;
    }
    amb_model_free(h);
  }
  int h   = amb_model_new(256, 512, 64, 64, 8, 8, 64, 64, 4096);
  int ok  = amb_model_config_check(h) == -1;
  amb_model_reg_write(h, AMB_REG_MODE, (0xFFu << 16) | AMB_MODE_TOPUP);
  amb_model_reg_write(h, AMB_REG_TOPUP, 9);
  ok = ok && amb_model_config_check(h) == 15;
  amb_model_reg_write(h, AMB_REG_TOPUP, 8);
  ok = ok && amb_model_config_check(h) == -1;
  amb_model_reg_write(h, AMB_REG_MODE, (0xFFu << 16) | AMB_MODE_TOPUP | AMB_MODE_STREAM_STORE);
  ok = ok && amb_model_config_check(h) == 16 && amb_model_session_start(h) == -1;
  amb_model_free(h);
  check(all && ok, "configuration check codes 0 to 16 on the default build");

  h  = amb_model_new(256, 512, 64, 64, 8, 8, 64, 64, 4096);
  ok = amb_model_reg_read(h, AMB_REG_SHAPE) == 0x249249u && amb_model_reg_read(h, AMB_REG_CAPTURE) == 0x112 &&
       amb_model_reg_read(h, AMB_REG_MODE) == 0x00FF0000u;
  uint32_t poly[AMB_WIDE_WORDS] = {0};
  amb_default_poly(64, poly);
  ok = ok && amb_model_reg_read(h, AMB_REG_POLY0) == poly[0] &&
       amb_model_reg_read(h, AMB_REG_POLY0 + 4) == poly[1] && amb_model_reg_read(h, AMB_REG_POLY0 + 8) == 0;
  amb_model_reg_write(h, AMB_REG_POLY0 + 8, 0xFFFFFFFFu);
  amb_model_reg_write(h, AMB_REG_LENGTH, 0xFFFFFFFFu);
  ok = ok && amb_model_reg_read(h, AMB_REG_POLY0 + 8) == 0 && amb_model_reg_read(h, AMB_REG_LENGTH) == 0x1FFF;
  ok = ok && amb_model_reg_write(h, 0x0AC, 1) == -1;
  amb_model_free(h);
  check(ok, "register reset values and reserved bits");
}

// ----------------------------------------------------------------------------
// Test-point phase table
// ----------------------------------------------------------------------------

static void test_phase_table(void) {
  int h  = amb_model_new(256, 512, 64, 64, 8, 8, 64, 64, 4096);
  int ok = amb_model_reg_read(h, AMB_REG_TP_PHASES) == 1 && amb_model_config_check(h) == -1;

  // Masks above TP_CTRL and TP_OBS, and phases above PHASES, hold nothing
  ok = ok && amb_model_set_tp_build(h, 3, 40, 5) == 0 && amb_model_set_tp_build(h, 9, 1, 1) == -1;
  amb_model_reg_write(h, AMB_REG_TP_CTRL0 + 4, 0xFFFFFFFFu);
  amb_model_reg_write(h, AMB_REG_TP_OBS0, 0xFFFFFFFFu);
  amb_model_reg_write(h, AMB_REG_TP_OBS0 + 4, 0xFFFFFFFFu);
  amb_model_reg_write(h, AMB_REG_TP_START0 + 12, 7);
  amb_model_reg_write(h, AMB_REG_TP_START0 + 4, 0xFFFFFFFFu);
  ok = ok && amb_model_reg_read(h, AMB_REG_TP_CTRL0 + 4) == 0xFFu &&
       amb_model_reg_read(h, AMB_REG_TP_OBS0) == 0x1Fu && amb_model_reg_read(h, AMB_REG_TP_OBS0 + 4) == 0 &&
       amb_model_reg_read(h, AMB_REG_TP_START0 + 12) == 0 &&
       amb_model_reg_read(h, AMB_REG_TP_START0 + 4) == 0x00FFFFFFu;

  // Check 22: count, phase 0 at 0, strictly ascending below P = 12
  amb_model_reg_write(h, AMB_REG_PATTERNS, (3u << 16) | 4);
  amb_model_reg_write(h, AMB_REG_TP_START0 + 4, 0);
  struct {
    uint32_t phases, start0, start1, start2;
    int      code;
  } cases[] = {{0, 0, 0, 0, 22},  {4, 0, 1, 2, 22},  {3, 0, 5, 11, -1}, {3, 1, 5, 11, 22},
               {3, 0, 5, 5, 22},  {3, 0, 6, 5, 22},  {3, 0, 5, 12, 22}, {2, 0, 11, 0, -1},
               {2, 0, 12, 0, 22}, {1, 0, 0, 0, -1},  {1, 3, 0, 0, 22}};
  for (unsigned i = 0; i < sizeof(cases) / sizeof(cases[0]); i++) {
    amb_model_reg_write(h, AMB_REG_TP_PHASES, cases[i].phases);
    amb_model_reg_write(h, AMB_REG_TP_START0, cases[i].start0);
    amb_model_reg_write(h, AMB_REG_TP_START0 + 4, cases[i].start1);
    amb_model_reg_write(h, AMB_REG_TP_START0 + 8, cases[i].start2);
    if (amb_model_config_check(h) != cases[i].code) {
      printf("  phases %u starts %u %u %u give check %d, expected %d\n", cases[i].phases,
             cases[i].start0, cases[i].start1, cases[i].start2, amb_model_config_check(h),
             cases[i].code);
      ok = 0;
    }
  }

  // Phase of every pattern, the final unload keeping the last one's
  amb_model_reg_write(h, AMB_REG_TP_PHASES, 3);
  amb_model_reg_write(h, AMB_REG_TP_START0, 0);
  amb_model_reg_write(h, AMB_REG_TP_START0 + 4, 5);
  amb_model_reg_write(h, AMB_REG_TP_START0 + 8, 11);
  for (int j = 0; j < 3; j++) amb_model_reg_write(h, AMB_REG_TP_CTRL0 + 8 * j, 0x100u << j);
  ok = ok && amb_model_tp_phase(h, 0) == -1 && amb_model_session_start(h) == 0;
  for (int p = 0; p <= 12; p++) {
    int phase = p < 5 ? 0 : p < 11 ? 1 : 2;
    ok = ok && amb_model_tp_phase(h, p) == phase &&
         amb_model_tp_enable(h, 0, p, 0) == (0x100u << phase);
  }
  amb_model_reg_write(h, AMB_REG_MODE, (0xFFu << 16) | AMB_MODE_TOPUP);
  ok = ok && amb_model_session_start(h) == 0 && amb_model_tp_phase(h, 7) == 0 &&
       amb_model_tp_enable(h, 0, 11, 0) == 0x100u;
  amb_model_free(h);
  check(ok, "test-point phase table: register masks, check 22 and phase of every pattern");
}

// ----------------------------------------------------------------------------
// Session cost
// ----------------------------------------------------------------------------

static void test_power_units(void) {
  int h  = amb_model_new(256, 512, 64, 64, 8, 8, 64, 64, 4096);
  int ok = amb_model_reg_read(h, AMB_REG_POWER) == 1 && amb_model_config_check(h) == -1;

  // Eight bits, then check 23 against PWR_LIMIT, after the phase table
  amb_model_reg_write(h, AMB_REG_POWER, 0x1FFu);
  ok = ok && amb_model_reg_read(h, AMB_REG_POWER) == 0xFFu && amb_model_config_check(h) == -1;
  ok = ok && amb_model_set_pwr_limit(h, 0) == -1 && amb_model_set_pwr_limit(h, 256) == -1;
  ok = ok && amb_model_set_pwr_limit(h, 37) == 0 && amb_model_config_check(h) == 23;
  amb_model_reg_write(h, AMB_REG_POWER, 37);
  ok = ok && amb_model_config_check(h) == -1;
  amb_model_reg_write(h, AMB_REG_POWER, 38);
  ok = ok && amb_model_config_check(h) == 23;
  amb_model_reg_write(h, AMB_REG_POWER, 0);
  ok = ok && amb_model_config_check(h) == 23;
  amb_model_reg_write(h, AMB_REG_TP_PHASES, 0);
  ok = ok && amb_model_config_check(h) == 22;
  amb_model_reset(h);
  ok = ok && amb_model_reg_read(h, AMB_REG_POWER) == 1 && amb_model_config_check(h) == -1;
  amb_model_free(h);
  check(ok, "session cost: POWER register, check 23 at PWR_LIMIT 255 and 37");
}

// ----------------------------------------------------------------------------
// Separation table
// ----------------------------------------------------------------------------

// One row per build given as PRPG_W:CHAINS, measured with the default
// polynomial over delays up to `window` ticks.
static int separation_table(int window, int count, char **builds) {
  printf("%6s  %6s  %2s  %3s  %4s  %s\n", "PRPG_W", "CHAINS", "T", "M", "SEP", "measured");
  for (int b = 0; b < count; b++) {
    int      w = 0, chains = 0, t, span, bound, first = -1, second = -1;
    uint32_t poly[AMB_WIDE_WORDS] = {0};
    if (sscanf(builds[b], "%d:%d", &w, &chains) != 2 ||
        amb_ps_params(w, chains, &t, NULL, &span, &bound) != 0 || amb_default_poly(w, poly) != 0) {
      printf("ERROR no phase shifter for build %s\n", builds[b]);
      return 1;
    }
    int sep = amb_ps_min_separation(w, chains, poly, window, &first, &second);
    if (sep < 0) {
      printf("ERROR separation search failed for build %s\n", builds[b]);
      return 1;
    }
    if (sep == 0)
      printf("%6d  %6d  %2d  %3d  %4d  none within %d\n", w, chains, t, span, bound, window);
    else
      printf("%6d  %6d  %2d  %3d  %4d  %d (outputs %d and %d)\n", w, chains, t, span, bound, sep,
             first, second);
  }
  return 0;
}

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
  setvbuf(stdout, NULL, _IOLBF, 0);
  if (argc > 1 && strcmp(argv[1], "--separation") == 0) {
    if (argc < 4) {
      printf("ERROR usage: test_model --separation WINDOW PRPG_W:CHAINS ...\n");
      return 1;
    }
    return separation_table(atoi(argv[2]), argc - 3, argv + 3);
  }

  test_ring_step();
  test_ring_period();
  test_ps_params();
  test_ps_shapes();
  test_ps_rank();
  test_separation();
  test_compactor_lists();
  test_compactor_properties();
  test_toggle();
  test_shaper();
  test_reseed();
  test_hold();
  test_masks();
  test_observation();
  test_intervals();
  test_topup();
  test_config();
  test_phase_table();
  test_power_units();

  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
