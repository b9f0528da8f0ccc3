// ============================================================================
// topup_sweep.c : top-up encoding rate of one build per call
// ============================================================================

#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "amb_model.h"

#define TARGET_PERCENT 95

static uint64_t rng_state;

static uint64_t rng(void) {
  rng_state ^= rng_state << 13;
  rng_state ^= rng_state >> 7;
  rng_state ^= rng_state << 17;
  return rng_state;
}

static int bit(const uint32_t *v, int i) { return (int)((v[i >> 5] >> (i & 31)) & 1u); }

// ----------------------------------------------------------------------------
// Load check
// ----------------------------------------------------------------------------

// Runs one top-up pattern on the solved words and compares every care bit
static int load_cube(int h, int chains, int words, const int *cells, const int *values, int care,
                     uint8_t *seen) {
  uint32_t scan_in[AMB_CHAIN_WORDS], shift_en[AMB_CHAIN_WORDS], out[AMB_CHAIN_WORDS] = {0};
  int      info[AMB_INFO_FIELDS];

  if (amb_model_session_start(h) != 0) return 0;
  for (int i = 0; i < words; i++) amb_model_chan_push(h, amb_model_cube_word(h, i));
  for (int i = 0; i < words; i++) amb_model_chan_push(h, 0);

  int status;
  while ((status = amb_model_next_tick(h, scan_in, shift_en, info)) == AMB_OK) {
    if (info[AMB_INFO_LOAD] == 0)
      for (int c = 0; c < chains; c++)
        seen[(size_t)info[AMB_INFO_TICK] * chains + c] = (uint8_t)bit(scan_in, c);
    if (info[AMB_INFO_OBSERVE] && amb_model_observe(h, out, NULL) != AMB_OK) return 0;
  }
  if (status != AMB_END) return 0;

  int ok = amb_model_chan_consumed(h) == 2 * words - amb_model_warmup(h);
  for (int i = 0; i < care && ok; i++) ok = seen[cells[i]] == values[i];
  return ok;
}

// ----------------------------------------------------------------------------
// Main
// ----------------------------------------------------------------------------

int main(int argc, char **argv) {
  int chains, width, channels, active, length, cubes;
  if (argc != 3 || sscanf(argv[1], "%d:%d:%d:%d:%d", &chains, &width, &channels, &active,
                          &length) != 5 || (cubes = atoi(argv[2])) < 1) {
    printf("ERROR usage: topup_sweep CHAINS:PRPG_W:CHANNELS:C:L CUBES\n");
    return 1;
  }

  int max_len = length < 16 ? 16 : length;
  int h       = amb_model_new(chains, max_len, width, 32, 1, channels, 1, 1, 512);
  if (h < 0) {
    printf("ERROR no model for %s\n", argv[1]);
    return 1;
  }
  amb_model_reg_write(h, AMB_REG_MODE, (1u << 16) | AMB_MODE_TOPUP);
  amb_model_reg_write(h, AMB_REG_TOPUP, (uint32_t)active);
  amb_model_reg_write(h, AMB_REG_LENGTH, (uint32_t)length);
  amb_model_reg_write(h, AMB_REG_PATTERNS, (1u << 16) | 1);
  if (amb_model_config_check(h) >= 0) {
    printf("ERROR configuration check %d refuses %s\n", amb_model_config_check(h), argv[1]);
    return 1;
  }

  // 80% of the injected bits, or every scan cell when there are fewer
  int    warmup   = amb_model_warmup(h);
  int    words    = amb_model_words_per_load(h);
  int    injected = active * words;
  size_t cells    = (size_t)chains * (size_t)length;
  int    care     = 4 * injected / 5;
  if ((size_t)care > cells) care = (int)cells;

  int     *cell   = malloc(sizeof(int) * (size_t)care);
  int     *value  = malloc(sizeof(int) * (size_t)care);
  uint8_t *used   = malloc(cells);
  uint8_t *seen   = malloc(cells);
  if (!cell || !value || !used || !seen) {
    printf("ERROR out of memory for %s\n", argv[1]);
    return 1;
  }

  // every row draws its own cubes, whatever order the rows run in
  rng_state = 0x9E3779B97F4A7C15ull ^ ((uint64_t)chains << 40) ^ ((uint64_t)width << 28) ^
              ((uint64_t)channels << 22) ^ ((uint64_t)active << 16) ^ (uint64_t)length;
  for (int i = 0; i < 16; i++) rng();

  int encoded = 0, loaded = 0, errors = 0;
  for (int n = 0; n < cubes; n++) {
    memset(used, 0, cells);
    amb_model_cube_clear(h);
    for (int i = 0; i < care; i++) {
      size_t pick;
      do pick = (size_t)(rng() % cells);
      while (used[pick]);
      used[pick] = 1;
      cell[i]    = (int)pick;
      value[i]   = (int)(rng() & 1u);
      amb_model_cube_set(h, (int)(pick / (size_t)chains), (int)(pick % (size_t)chains), value[i]);
    }

    int result = amb_model_cube_solve(h);
    if (result < 0) errors++;
    if (result == 1) {
      encoded++;
      loaded += load_cube(h, chains, words, cell, value, care, seen);
    }
  }

  double percent = 100.0 * encoded / cubes;
  int    pass    = errors == 0 && loaded == encoded && 100 * encoded >= TARGET_PERCENT * cubes;
  printf("%s CHAINS=%d PRPG_W=%d CHANNELS=%d C=%d L=%d WARMUP=%d care=%d/%d encoded=%d/%d "
         "%.1f%% loaded=%d errors=%d\n",
         pass ? "PASS" : "FAIL", chains, width, channels, active, length, warmup, care, injected,
         encoded, cubes, percent, loaded, errors);

  free(cell);
  free(value);
  free(used);
  free(seen);
  amb_model_free(h);
  return pass ? 0 : 2;
}
