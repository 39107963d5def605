#ifndef RSF_TB_COMMON_H
#define RSF_TB_COMMON_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* Traffic patterns, in the order of pattern_e */
enum { RSF_PATTERN_UNIFORM, RSF_PATTERN_TRANS_DIAGONAL, RSF_PATTERN_BI_DIAGONAL, RSF_PATTERN_SPREAD };

/* Random numbers */
uint64_t rsf_splitmix(uint64_t *state);
double rsf_uniform01(uint64_t *rng);
int rsf_below(uint64_t *rng, int n);
int rsf_geometric(uint64_t *rng, double mean);
int rsf_draw_dest(uint64_t *rng, int pattern, int src, int ports);
int rsf_draw_tc(uint64_t *rng, int tc_mask);

/* Growing queue of ids */
typedef struct {
  uint32_t *ids;
  unsigned head, tail, size;   /* tail - head entries, size a power of two */
} rsf_fifo_t;

void rsf_fifo_push(rsf_fifo_t *f, uint32_t id);
int rsf_fifo_count(const rsf_fifo_t *f);
uint32_t rsf_fifo_at(const rsf_fifo_t *f, int i);
uint32_t rsf_fifo_pop(rsf_fifo_t *f);
void rsf_fifo_free(rsf_fifo_t *f);

/* Traffic settings */
void rsf_class_map(int class_of_tc[8], int class_map);
uint64_t rsf_group_map(int low, int high);

#ifdef __cplusplus
}
#endif

#endif
