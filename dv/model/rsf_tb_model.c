#include "rsf_tb_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#define PORTS 64
#define CELL_BYTES 128
#define BEAT_BYTES 32
#define CLASSES 2
#define FLIGHT (1u << 21)
#define MAX_ERRORS_SHOWN 20

enum { PATTERN_UNIFORM, PATTERN_TRANS_DIAGONAL, PATTERN_BI_DIAGONAL, PATTERN_SPREAD };
enum { CELL_FREE, CELL_QUEUED, CELL_ACCEPTED, CELL_DELIVERED, CELL_LOST };

typedef struct {
  uint32_t id;
  uint8_t state;
  uint8_t src;
  uint8_t dest;                /* output port, or the raw dest field of a bad header */
  uint8_t tc;
  uint8_t fault;               /* TB_FAULT_*, 0 for a good cell */
  uint8_t measured;            /* arrived inside the delay window */
  int64_t gen_slot;
  int64_t accept_cycle;
  int64_t shadow_slot;         /* departure slot in the output-queued switch */
  uint32_t crc;
} cell_t;

typedef struct {
  uint32_t *ids;
  unsigned head, tail, size;   /* tail - head entries, size a power of two */
} fifo_t;

typedef struct {
  int on;                      /* bursty: cells left in the burst */
  int idle;                    /* bursty: idle slots left */
  int dest;
} source_t;

static struct {
  uint64_t rng;
  uint64_t seed;
  int ports;
  int modules;

  int pattern;
  int bursty;
  double load;
  int tc_mask;                 /* traffic classes drawn from this set */

  uint32_t next_id;
  cell_t *cells;               /* by id modulo FLIGHT */
  fifo_t line[PORTS];          /* line card queue per source port */
  fifo_t flow[PORTS][PORTS][CLASSES];
  source_t source[PORTS];
  int class_of_tc[8];

  int64_t shadow_next[PORTS];

  long errors;
  long generated, accepted, delivered, lost, expected_drops;
  long fault_sent[TB_FAULTS];
  long window_offered, window_delivered;
  int64_t window_start, window_end;      /* slots, end exclusive */
  double delay_sum, shadow_sum, delay_min, delay_max;
  long delay_cells;
  long per_port_out[PORTS];
  long per_port_in[PORTS];
} tb;

/* RANDOM NUMBERS */

static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double uniform01(void) { return (double)(splitmix(&tb.rng) >> 11) * (1.0 / 9007199254740992.0); }

static int below(int n) { return (int)(splitmix(&tb.rng) % (uint64_t)n); }

int tb_random(int n) { return n > 0 ? below(n) : 0; }

/* ERRORS */

static void fail(const char *fmt, ...) __attribute__((format(printf, 1, 2)));

static void fail(const char *fmt, ...) {
  va_list args;
  tb.errors++;
  if (tb.errors > MAX_ERRORS_SHOWN) return;
  va_start(args, fmt);
  printf("ERROR scoreboard: ");
  vprintf(fmt, args);
  printf("\n");
  va_end(args);
}

int tb_errors(void) { return (int)tb.errors; }

/* FIFOS */

static void fifo_push(fifo_t *f, uint32_t id) {
  if (f->tail - f->head == f->size) {
    unsigned size = f->size ? f->size * 2 : 16;
    uint32_t *ids = (uint32_t *)malloc(size * sizeof *ids);
    for (unsigned k = 0; k < f->size; k++) ids[k] = f->ids[(f->head + k) & (f->size - 1)];
    free(f->ids);
    f->tail -= f->head;
    f->head = 0;
    f->ids = ids;
    f->size = size;
  }
  f->ids[f->tail++ & (f->size - 1)] = id;
}

static int fifo_empty(const fifo_t *f) { return f->head == f->tail; }

static uint32_t fifo_front(const fifo_t *f) { return f->ids[f->head & (f->size - 1)]; }

static void fifo_pop(fifo_t *f) { f->head++; }

static void fifo_free(fifo_t *f) {
  free(f->ids);
  memset(f, 0, sizeof *f);
}

/* CELLS */

static cell_t *cell_of(uint32_t id) {
  cell_t *c = &tb.cells[id & (FLIGHT - 1)];
  return c->state != CELL_FREE && c->id == id ? c : NULL;
}

static uint8_t header_byte0(const cell_t *c) {
  int version = c->fault == TB_FAULT_VERSION ? 2 : 1;
  return (uint8_t)(version | (c->tc << 5));
}

/* The whole cell follows from the seed and the id, so only the record is
 * kept while the cell is in flight. */
static void cell_bytes(const cell_t *c, uint8_t *bytes) {
  uint64_t state = tb.seed ^ ((uint64_t)c->id * 0x2545f4914f6cdd1dull);
  int dest = c->fault == TB_FAULT_DEST ? PORTS + c->dest : c->dest;

  for (int k = 0; k < CELL_BYTES; k += 8) {
    uint64_t word = splitmix(&state);
    memcpy(bytes + k, &word, 8);
  }

  bytes[0] = header_byte0(c);
  bytes[1] = (uint8_t)dest;
  bytes[2] = (uint8_t)((dest >> 8) & 3);
  bytes[3] = 0;
  if (c->fault == TB_FAULT_RESERVED) bytes[2] |= 1 << (2 + (c->id % 6));
  bytes[14] = c->fault == TB_FAULT_RESERVED_HIGH ? (uint8_t)(1 << (c->id % 8)) : 0;
  bytes[15] = 0;
  for (int k = 0; k < 15; k++) bytes[15] ^= bytes[k];
  if (c->fault == TB_FAULT_CHECK) bytes[15] ^= 0x10;

  /* payload tag for the scoreboard */
  memcpy(bytes + 16, &c->id, 4);
  bytes[20] = c->src;
  bytes[21] = c->dest;
  bytes[22] = c->tc;
  bytes[23] = c->fault;
}

static uint32_t new_cell(int src, int dest, int tc, int fault) {
  uint32_t id = tb.next_id++;
  cell_t *c = &tb.cells[id & (FLIGHT - 1)];
  uint8_t bytes[CELL_BYTES];

  if (c->state != CELL_FREE) fail("more than %u cells in flight, id %u", FLIGHT, id);
  memset(c, 0, sizeof *c);
  c->id = id;
  c->state = CELL_QUEUED;
  c->src = (uint8_t)src;
  c->dest = (uint8_t)dest;
  c->tc = (uint8_t)tc;
  c->fault = (uint8_t)fault;
  cell_bytes(c, bytes);
  c->crc = (uint32_t)crc32(0, bytes, CELL_BYTES);
  fifo_push(&tb.line[src], id);
  tb.generated++;
  return id;
}

/* SETUP */

void tb_init(int seed, int modules, int ports_per_module) {
  for (int p = 0; p < PORTS; p++) {
    fifo_free(&tb.line[p]);
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) fifo_free(&tb.flow[p][d][k]);
  }
  free(tb.cells);
  memset(&tb, 0, sizeof tb);
  tb.seed = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 1;
  tb.rng = tb.seed;
  tb.modules = modules;
  tb.ports = modules * ports_per_module;
  tb.cells = (cell_t *)calloc(FLIGHT, sizeof *tb.cells);
  tb.tc_mask = 1;
  tb.window_end = -1;
}

void tb_set_traffic(int pattern, int bursty, double load, int tc_mask) {
  tb.pattern = pattern;
  tb.bursty = bursty;
  tb.load = load;
  tb.tc_mask = tc_mask ? tc_mask : 1;
  memset(tb.source, 0, sizeof tb.source);
}

void tb_set_class_map(int class_map) {
  for (int t = 0; t < 8; t++) tb.class_of_tc[t] = (class_map >> t) & 1;
}

void tb_set_window(int start_slot, int end_slot) {
  tb.window_start = start_slot;
  tb.window_end = end_slot;
}

/* TRAFFIC */

static int draw_dest(int src) {
  int n = tb.ports;
  switch (tb.pattern) {
    case PATTERN_TRANS_DIAGONAL:
      if (uniform01() < 0.5) return src;
      return (src + 1 + below(n - 1)) % n;
    case PATTERN_BI_DIAGONAL:
      return uniform01() < 2.0 / 3.0 ? src : (src + 1) % n;
    case PATTERN_SPREAD:
      return (src + 1 + below(n - 1)) % n;
    default:
      return below(n);
  }
}

static int draw_tc(void) {
  int tc;
  do tc = below(8);
  while (!((tb.tc_mask >> tc) & 1));
  return tc;
}

static int geometric(double mean) {
  /* idle slots with this mean, zero allowed */
  double stay = mean / (1.0 + mean);
  int slots = 0;
  while (uniform01() < stay) slots++;
  return slots;
}

void tb_generate(int slot) {
  for (int p = 0; p < tb.ports; p++) {
    source_t *s = &tb.source[p];
    int dest = -1;

    if (!tb.bursty) {
      if (uniform01() < tb.load) dest = draw_dest(p);
    } else {
      if (s->on == 0 && s->idle > 0) {
        s->idle--;
      } else {
        if (s->on == 0) s->dest = draw_dest(p);
        dest = s->dest;
        s->on = 1;
        if (uniform01() < 1.0 / 16.0) {
          s->on = 0;
          s->idle = geometric(16.0 * (1.0 - tb.load) / tb.load);
        }
      }
    }
    if (dest < 0) continue;

    uint32_t id = new_cell(p, dest, draw_tc(), TB_FAULT_NONE);
    tb.cells[id & (FLIGHT - 1)].gen_slot = slot;
    if (slot >= tb.window_start && slot < tb.window_end) tb.window_offered++;
  }
}

int tb_send_cell(int src, int dest, int tc, int fault) {
  uint32_t id = new_cell(src, dest, tc, fault);
  if (fault) tb.fault_sent[fault]++;
  return (int)id;
}

/* INGRESS SIDE */

int tb_line_backlog(int port) { return (int)(tb.line[port].tail - tb.line[port].head); }

int tb_source_beat(int port, int beat, svBitVecVal *data, svBit *last) {
  uint8_t bytes[CELL_BYTES];
  cell_t *c;

  if (fifo_empty(&tb.line[port])) return 0;
  c = cell_of(fifo_front(&tb.line[port]));
  cell_bytes(c, bytes);
  for (int w = 0; w < BEAT_BYTES / 4; w++) {
    const uint8_t *b = bytes + beat * BEAT_BYTES + 4 * w;
    data[w] = (svBitVecVal)b[0] | (svBitVecVal)b[1] << 8 | (svBitVecVal)b[2] << 16 |
              (svBitVecVal)b[3] << 24;
  }
  if (c->fault == TB_FAULT_EARLY_LAST)
    *last = beat == 1;
  else if (c->fault == TB_FAULT_NO_LAST)
    *last = 0;
  else
    *last = beat == 3;
  return 1;
}

/* Beats of the cell at the head of the port, 4 for a good cell. */
int tb_source_beats(int port) {
  cell_t *c;
  if (fifo_empty(&tb.line[port])) return 0;
  c = cell_of(fifo_front(&tb.line[port]));
  return c->fault == TB_FAULT_EARLY_LAST ? 2 : 4;
}

void tb_source_done(int port, long long cycle) {
  cell_t *c = cell_of(fifo_front(&tb.line[port]));
  int64_t slot = cycle / 4;

  fifo_pop(&tb.line[port]);
  c->accept_cycle = cycle;
  if (c->fault) {
    c->state = CELL_FREE;
    tb.expected_drops++;
    return;
  }
  c->state = CELL_ACCEPTED;
  tb.accepted++;
  tb.per_port_in[c->src]++;
  fifo_push(&tb.flow[c->src][c->dest][tb.class_of_tc[c->tc]], c->id);

  if (tb.shadow_next[c->dest] < slot) tb.shadow_next[c->dest] = slot;
  c->shadow_slot = tb.shadow_next[c->dest]++;
  c->measured = c->gen_slot >= tb.window_start && c->gen_slot < tb.window_end;
}

/* Cells still waiting at a line card are forgotten, as at a reset. */
void tb_flush_lines(void) {
  for (int p = 0; p < PORTS; p++)
    while (!fifo_empty(&tb.line[p])) {
      cell_t *c = cell_of(fifo_front(&tb.line[p]));
      if (c) c->state = CELL_FREE;
      fifo_pop(&tb.line[p]);
    }
}

/* EGRESS SIDE */

void tb_sink_cell(int port, const svBitVecVal *data, int tuser, long long first_cycle) {
  uint8_t seen[CELL_BYTES];
  uint8_t expected[CELL_BYTES];
  uint32_t id;
  cell_t *c;
  int cls;
  fifo_t *f;
  int64_t out_slot = first_cycle / 4;

  for (int w = 0; w < CELL_BYTES / 4; w++)
    for (int b = 0; b < 4; b++) seen[4 * w + b] = (uint8_t)(data[w] >> (8 * b));
  memcpy(&id, seen + 16, 4);
  tb.per_port_out[port]++;

  c = cell_of(id);
  if (!c) {
    fail("port %d: cell id %u unknown or already delivered", port, id);
    return;
  }
  if (c->state == CELL_LOST) {
    fail("port %d: cell %u from port %d arrived after a later cell of its flow", port, id, c->src);
    c->state = CELL_FREE;
    tb.lost--;
    return;
  }
  if (c->state != CELL_ACCEPTED) {
    fail("port %d: cell %u was never accepted at ingress", port, id);
    return;
  }

  cell_bytes(c, expected);
  if ((uint32_t)crc32(0, seen, CELL_BYTES) != c->crc) fail("port %d: cell %u end-to-end CRC mismatch", port, id);
  for (int k = 0; k < CELL_BYTES; k++)
    if (seen[k] != expected[k]) {
      fail("port %d: cell %u byte %d is %02x, expected %02x", port, id, k, seen[k], expected[k]);
      break;
    }
  if (port != c->dest) fail("cell %u for port %d left on port %d", id, c->dest, port);

  cls = tb.class_of_tc[c->tc];
  if (tuser != (cls << 6 | c->src))
    fail("port %d: cell %u tuser %02x, expected %02x", port, id, tuser, cls << 6 | c->src);

  /* order per source, output port and class */
  f = &tb.flow[c->src][c->dest][cls];
  while (!fifo_empty(f) && fifo_front(f) != id) {
    cell_t *skipped = cell_of(fifo_front(f));
    if (skipped) {
      skipped->state = CELL_LOST;
      tb.lost++;
    }
    fifo_pop(f);
  }
  if (!fifo_empty(f)) fifo_pop(f);

  c->state = CELL_FREE;
  tb.delivered++;
  if (out_slot >= tb.window_start && out_slot < tb.window_end) tb.window_delivered++;

  if (c->measured) {
    double delay = (double)(first_cycle - c->accept_cycle) / 4.0;
    double shadow = (double)(c->shadow_slot - c->accept_cycle / 4);
    if (tb.delay_cells == 0 || delay < tb.delay_min) tb.delay_min = delay;
    if (delay > tb.delay_max) tb.delay_max = delay;
    tb.delay_sum += delay;
    tb.shadow_sum += shadow;
    tb.delay_cells++;
  }
}

/* Cells accepted and not delivered are lost from here on. */
int tb_close_flows(void) {
  long missing = 0;
  for (int s = 0; s < PORTS; s++)
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) {
        fifo_t *f = &tb.flow[s][d][k];
        while (!fifo_empty(f)) {
          cell_t *c = cell_of(fifo_front(f));
          if (c && c->state == CELL_ACCEPTED) {
            c->state = CELL_LOST;
            missing++;
          }
          fifo_pop(f);
        }
      }
  tb.lost += missing;
  return (int)missing;
}

/* Forget every cell inside the fabric, as a reset does. */
void tb_restart(void) {
  tb_flush_lines();
  for (int s = 0; s < PORTS; s++)
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) {
        fifo_t *f = &tb.flow[s][d][k];
        while (!fifo_empty(f)) {
          cell_t *c = cell_of(fifo_front(f));
          if (c) c->state = CELL_FREE;
          fifo_pop(f);
        }
      }
  for (uint32_t k = 0; k < FLIGHT; k++) tb.cells[k].state = CELL_FREE;
  memset(tb.shadow_next, 0, sizeof tb.shadow_next);
  tb.generated = tb.accepted = tb.delivered = tb.lost = tb.expected_drops = 0;
  memset(tb.fault_sent, 0, sizeof tb.fault_sent);
  memset(tb.per_port_out, 0, sizeof tb.per_port_out);
  memset(tb.per_port_in, 0, sizeof tb.per_port_in);
}

/* RESULTS */

int tb_count(int which) {
  switch (which) {
    case TB_GENERATED: return (int)tb.generated;
    case TB_ACCEPTED: return (int)tb.accepted;
    case TB_DELIVERED: return (int)tb.delivered;
    case TB_LOST: return (int)tb.lost;
    case TB_EXPECTED_DROPS: return (int)tb.expected_drops;
    case TB_WINDOW_OFFERED: return (int)tb.window_offered;
    case TB_WINDOW_DELIVERED: return (int)tb.window_delivered;
    case TB_DELAY_CELLS: return (int)tb.delay_cells;
    default: return -1;
  }
}

int tb_fault_sent(int fault) { return fault > 0 && fault < TB_FAULTS ? (int)tb.fault_sent[fault] : 0; }

int tb_port_out(int port) { return (int)tb.per_port_out[port]; }

int tb_port_in(int port) { return (int)tb.per_port_in[port]; }

double tb_delay(int which) {
  if (tb.delay_cells == 0) return -1.0;
  switch (which) {
    case TB_DELAY_MEAN: return tb.delay_sum / (double)tb.delay_cells;
    case TB_DELAY_SHADOW_MEAN: return tb.shadow_sum / (double)tb.delay_cells;
    case TB_DELAY_MIN: return tb.delay_min;
    case TB_DELAY_MAX: return tb.delay_max;
    default: return -1.0;
  }
}

void tb_clear_delay(void) {
  tb.delay_sum = tb.shadow_sum = tb.delay_min = tb.delay_max = 0.0;
  tb.delay_cells = 0;
}

/* LINK CRC */

/* CRC of a link cell: 8 tag bytes, low byte first, then the 128 cell bytes. */
int tb_link_crc(const svBitVecVal *tag, const svBitVecVal *data) {
  uint8_t bytes[8 + CELL_BYTES];
  for (int w = 0; w < 2; w++)
    for (int b = 0; b < 4; b++) bytes[4 * w + b] = (uint8_t)(tag[w] >> (8 * b));
  for (int w = 0; w < CELL_BYTES / 4; w++)
    for (int b = 0; b < 4; b++) bytes[8 + 4 * w + b] = (uint8_t)(data[w] >> (8 * b));
  return (int)(uint32_t)crc32(0, bytes, sizeof bytes);
}
