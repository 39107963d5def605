#include "rsf_tb_common.h"

#include <stdlib.h>
#include <string.h>

/* RANDOM NUMBERS */

uint64_t rsf_splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

double rsf_uniform01(uint64_t *rng) { return (double)(rsf_splitmix(rng) >> 11) * (1.0 / 9007199254740992.0); }

int rsf_below(uint64_t *rng, int n) { return (int)(rsf_splitmix(rng) % (uint64_t)n); }

/* Failures before a success, with this mean, zero allowed */
int rsf_geometric(uint64_t *rng, double mean) {
  double stay = mean / (1.0 + mean);
  int count = 0;
  while (rsf_uniform01(rng) < stay) count++;
  return count;
}

int rsf_draw_dest(uint64_t *rng, int pattern, int src, int ports) {
  switch (pattern) {
    case RSF_PATTERN_TRANS_DIAGONAL:
      if (rsf_uniform01(rng) < 0.5) return src;
      return (src + 1 + rsf_below(rng, ports - 1)) % ports;
    case RSF_PATTERN_BI_DIAGONAL:
      return rsf_uniform01(rng) < 2.0 / 3.0 ? src : (src + 1) % ports;
    case RSF_PATTERN_SPREAD:
      return (src + 1 + rsf_below(rng, ports - 1)) % ports;
    default:
      return rsf_below(rng, ports);
  }
}

int rsf_draw_tc(uint64_t *rng, int tc_mask) {
  int tc;
  do tc = rsf_below(rng, 8);
  while (!((tc_mask >> tc) & 1));
  return tc;
}

/* FIFOS */

void rsf_fifo_push(rsf_fifo_t *f, uint32_t id) {
  if (f->tail - f->head == f->size) {
    unsigned size = f->size ? 2 * f->size : 16;
    uint32_t *ids = (uint32_t *)malloc(size * sizeof *ids);
    for (unsigned i = 0; i < f->size; i++) ids[i] = f->ids[(f->head + i) & (f->size - 1)];
    free(f->ids);
    f->tail -= f->head;
    f->head = 0;
    f->ids = ids;
    f->size = size;
  }
  f->ids[f->tail++ & (f->size - 1)] = id;
}

int rsf_fifo_count(const rsf_fifo_t *f) { return (int)(f->tail - f->head); }

uint32_t rsf_fifo_at(const rsf_fifo_t *f, int i) { return f->ids[(f->head + (unsigned)i) & (f->size - 1)]; }

uint32_t rsf_fifo_pop(rsf_fifo_t *f) { return f->ids[f->head++ & (f->size - 1)]; }

void rsf_fifo_free(rsf_fifo_t *f) {
  free(f->ids);
  memset(f, 0, sizeof *f);
}

/* SETTINGS */

void rsf_class_map(int class_of_tc[8], int class_map) {
  for (int t = 0; t < 8; t++) class_of_tc[t] = (class_map >> t) & 1;
}

uint64_t rsf_group_map(int low, int high) { return (uint64_t)(uint32_t)low | (uint64_t)(uint32_t)high << 32; }
