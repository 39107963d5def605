#include "rsf_tb_model.h"

#include <stdarg.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "rsf_tb_common.h"

#define PORTS 64
#define CELL_BYTES 128
#define BEAT_BYTES 32
#define CLASSES 2
#define FLIGHT (1u << 21)
#define MAX_ERRORS_SHOWN 20
#define MODULES 8
#define GROUPS 1024
#define MC_POOL (1u << 16)          /* multicast cells accepted and not yet resolved */
#define NO_ID 0xffffffffu
#define RECOVERY_WINDOWS 512
#define RECOVERY_LATE 512            /* slots after a window's end that are told apart */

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
  int32_t recovery_window;     /* window of its generation slot, -1 none */
  int64_t accept_cycle;
  int64_t shadow_slot;         /* departure slot in the output-queued switch */
  uint32_t crc;
  uint8_t mcast;
  uint8_t cms_entered;         /* CMs whose input link carried the cell */
  uint16_t group;
  int32_t pool;                /* multicast: entry of its copy record, -1 before acceptance */
} cell_t;

/* Copies of one accepted multicast cell */
typedef struct {
  uint32_t id;
  uint64_t map;                /* ports looked up at ingress, masked by the paths in service */
  uint64_t pending;            /* copies not yet seen and not yet written off */
  uint64_t delivered;
  uint8_t removed_oms;
  int32_t shadow[PORTS];       /* departure slot less the arrival slot, per copy */
} mc_copies_t;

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
  rsf_fifo_t line[PORTS];          /* line card queue per source port */
  rsf_fifo_t flow[PORTS][PORTS][CLASSES];
  source_t source[PORTS];
  int class_of_tc[8];

  int64_t shadow_next[PORTS];

  /* multicast */
  uint64_t group_map[GROUPS];  /* the table as software wrote it */
  double mc_fraction;
  int mc_group_first, mc_group_count;
  mc_copies_t *pool;
  int32_t pool_free[MC_POOL];
  int pool_top;
  int om_up[MODULES];
  int direct_up[MODULES][MODULES];
  uint32_t direct_down_id[MODULES][MODULES]; /* first cell id generated after the link left */
  int ports_per_module;
  long mc_cells, mc_copies_expected, mc_copies_delivered, mc_copies_lost, mc_copies_removed;
  long mc_nopath_cells, mc_cells_pending, mc_om_copies_removed;
  long mc_om_cells;            /* accepted cells times the OMs in their map */
  int held_group;              /* cells of this group wait at their line cards, -1 none */

  /* faults */
  int failed_cm;               /* losses are expected only among cells that entered it, -1 none */
  long lost_in_failed_cm, lost_elsewhere;

  long errors;
  long generated, accepted, delivered, lost, expected_drops;
  long fault_sent[TB_FAULTS];
  long window_offered, window_delivered;
  int64_t window_start, window_end;      /* slots, end exclusive */

  /* Consecutive windows of unicast cells by generation slot. Each cell also
   * leaves an ideal output-queued switch fed at its generation slot. */
  int64_t recovery_start;
  int recovery_length, recovery_count;
  int64_t ideal_next[PORTS];
  long recovery_offered[RECOVERY_WINDOWS];
  long recovery_left[RECOVERY_WINDOWS][RECOVERY_LATE]; /* [0] before the end, [n] in slot end + n - 1 */
  long recovery_ideal[RECOVERY_WINDOWS][RECOVERY_LATE];
  double delay_sum, shadow_sum, delay_min, delay_max;
  long delay_cells;
  long per_port_out[PORTS];
  long per_port_lost[PORTS];   /* losses by the output port that missed the cell */
  long per_port_in[PORTS];
} tb;

/* RANDOM NUMBERS */

static double uniform01(void) { return rsf_uniform01(&tb.rng); }

static int below(int n) { return rsf_below(&tb.rng, n); }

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

static uint32_t fifo_front(const rsf_fifo_t *f) { return rsf_fifo_at(f, 0); }

/* CELLS */

static cell_t *cell_of(uint32_t id) {
  cell_t *c = &tb.cells[id & (FLIGHT - 1)];
  return c->state != CELL_FREE && c->id == id ? c : NULL;
}

static uint8_t header_byte0(const cell_t *c) {
  int version = c->fault == TB_FAULT_VERSION ? 2 : 1;
  return (uint8_t)(version | (c->mcast << 4) | (c->tc << 5));
}

/* The whole cell follows from the seed and the id, so only the record is
 * kept while the cell is in flight. */
static void cell_bytes(const cell_t *c, uint8_t *bytes) {
  uint64_t state = tb.seed ^ ((uint64_t)c->id * 0x2545f4914f6cdd1dull);
  int dest = c->mcast ? c->group : c->fault == TB_FAULT_DEST ? PORTS + c->dest : c->dest;

  for (int k = 0; k < CELL_BYTES; k += 8) {
    uint64_t word = rsf_splitmix(&state);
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
  bytes[21] = c->mcast ? (uint8_t)c->group : c->dest;
  bytes[22] = (uint8_t)(c->tc | c->mcast << 7);
  bytes[23] = c->fault;
}

static uint32_t new_cell_of(int src, int dest, int tc, int fault, int mcast, int group) {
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
  c->mcast = (uint8_t)mcast;
  c->group = (uint16_t)group;
  c->pool = -1;
  c->recovery_window = -1;
  cell_bytes(c, bytes);
  c->crc = (uint32_t)crc32(0, bytes, CELL_BYTES);
  rsf_fifo_push(&tb.line[src], id);
  tb.generated++;
  return id;
}

static uint32_t new_cell(int src, int dest, int tc, int fault) { return new_cell_of(src, dest, tc, fault, 0, 0); }

/* LOSS PLACE */

static void note_loss(const cell_t *c, int port) {
  tb.per_port_lost[port]++;
  if (tb.failed_cm >= 0 && ((c->cms_entered >> tb.failed_cm) & 1)) tb.lost_in_failed_cm++;
  else tb.lost_elsewhere++;
}

/* MULTICAST PATHS */

static int popcount64(uint64_t v) { return __builtin_popcountll(v); }

/* Ports a multicast cell from this IM can reach: its OM in service and the
 * direct link from the IM to it in service. */
static uint64_t path_ports(int im) {
  uint64_t ports = 0;
  for (int j = 0; j < tb.modules; j++)
    if (tb.om_up[j] && tb.direct_up[im][j])
      for (int l = 0; l < tb.ports_per_module; l++) ports |= 1ull << (j * tb.ports_per_module + l);
  return ports;
}

static uint64_t built_ports(void) { return tb.ports >= 64 ? ~0ull : (1ull << tb.ports) - 1; }

static uint64_t lookup_map(int src, int group) {
  return tb.group_map[group] & built_ports() & path_ports(src / tb.ports_per_module);
}

static void reset_paths(void) {
  for (int i = 0; i < MODULES; i++) {
    tb.om_up[i] = 1;
    for (int j = 0; j < MODULES; j++) {
      tb.direct_up[i][j] = 1;
      tb.direct_down_id[i][j] = NO_ID;
    }
  }
}

static void pool_reset(void) {
  tb.pool_top = 0;
  for (int k = MC_POOL - 1; k >= 0; k--) tb.pool_free[tb.pool_top++] = k;
  tb.mc_cells_pending = 0;
}

static int pool_take(uint32_t id) {
  if (tb.pool_top == 0) {
    fail("more than %u multicast cells unresolved", MC_POOL);
    return -1;
  }
  int k = tb.pool_free[--tb.pool_top];
  memset(&tb.pool[k], 0, sizeof tb.pool[k]);
  tb.pool[k].id = id;
  tb.mc_cells_pending++;
  return k;
}

/* A multicast cell leaves the model once each copy was seen or written off. */
static void mc_release(cell_t *c) {
  mc_copies_t *m;
  if (c->pool < 0) return;
  m = &tb.pool[c->pool];
  if (m->pending) return;
  if (m->delivered == m->map) tb.delivered++;
  tb.pool_free[tb.pool_top++] = c->pool;
  tb.mc_cells_pending--;
  c->pool = -1;
  c->state = CELL_FREE;
}

/* A copy toward an OM whose direct link left service after the cell was
 * looked up may be removed from its set and counted as a no-path drop. */
static int copy_removable(const cell_t *c, int port) {
  int im = c->src / tb.ports_per_module;
  int om = port / tb.ports_per_module;
  uint32_t down = tb.direct_down_id[im][om];
  return down != NO_ID && c->id < down;
}

/* One copy that will not come: removed by the rule above or lost. */
static void mc_write_off(cell_t *c, int port) {
  mc_copies_t *m = &tb.pool[c->pool];
  if (!((m->pending >> port) & 1)) return;
  m->pending &= ~(1ull << port);
  if (copy_removable(c, port)) {
    int om = port / tb.ports_per_module;
    tb.mc_copies_removed++;
    if (!((m->removed_oms >> om) & 1)) tb.mc_om_copies_removed++;
    m->removed_oms |= (uint8_t)(1u << om);
  } else {
    tb.mc_copies_lost++;
    tb.lost++;
    note_loss(c, port);
  }
  mc_release(c);
}

/* SETUP */

void tb_init(int seed, int modules, int ports_per_module) {
  for (int p = 0; p < PORTS; p++) {
    rsf_fifo_free(&tb.line[p]);
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) rsf_fifo_free(&tb.flow[p][d][k]);
  }
  free(tb.cells);
  free(tb.pool);
  memset(&tb, 0, sizeof tb);
  tb.seed = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 1;
  tb.rng = tb.seed;
  tb.modules = modules;
  tb.ports = modules * ports_per_module;
  tb.cells = (cell_t *)calloc(FLIGHT, sizeof *tb.cells);
  tb.tc_mask = 1;
  tb.window_end = -1;
  tb.ports_per_module = ports_per_module;
  tb.pool = (mc_copies_t *)calloc(MC_POOL, sizeof *tb.pool);
  pool_reset();
  reset_paths();
  tb.failed_cm = -1;
  tb.held_group = -1;
}

void tb_set_traffic(int pattern, int bursty, double load, int tc_mask) {
  tb.pattern = pattern;
  tb.bursty = bursty;
  tb.load = load;
  tb.tc_mask = tc_mask ? tc_mask : 1;
  memset(tb.source, 0, sizeof tb.source);
}

void tb_set_class_map(int class_map) {
  rsf_class_map(tb.class_of_tc, class_map);
}

void tb_set_window(int start_slot, int end_slot) {
  tb.window_start = start_slot;
  tb.window_end = end_slot;
}

void tb_set_recovery(int start_slot, int length, int count) {
  tb.recovery_start = start_slot;
  tb.recovery_length = length > 0 ? length : 1;
  tb.recovery_count = count < 0 ? 0 : count > RECOVERY_WINDOWS ? RECOVERY_WINDOWS : count;
  memset(tb.ideal_next, 0, sizeof tb.ideal_next);
  memset(tb.recovery_offered, 0, sizeof tb.recovery_offered);
  memset(tb.recovery_left, 0, sizeof tb.recovery_left);
  memset(tb.recovery_ideal, 0, sizeof tb.recovery_ideal);
}

static int recovery_window_of(int64_t slot) {
  int64_t k;
  if (tb.recovery_count == 0 || slot < tb.recovery_start) return -1;
  k = (slot - tb.recovery_start) / tb.recovery_length;
  return k < tb.recovery_count ? (int)k : -1;
}

static int recovery_late(int window, int64_t slot) {
  int64_t late = slot - (tb.recovery_start + (int64_t)(window + 1) * tb.recovery_length);
  return late < 0 ? 0 : late + 1 < RECOVERY_LATE ? (int)late + 1 : RECOVERY_LATE - 1;
}

/* A unicast cell generated in slot: its window and its ideal departure */
static void recovery_offer(cell_t *c, int64_t slot) {
  int64_t ideal;
  c->recovery_window = recovery_window_of(slot);
  if (c->recovery_window < 0) return;
  ideal = tb.ideal_next[c->dest] > slot ? tb.ideal_next[c->dest] : slot;
  tb.ideal_next[c->dest] = ideal + 1;
  tb.recovery_offered[c->recovery_window]++;
  tb.recovery_ideal[c->recovery_window][recovery_late(c->recovery_window, ideal)]++;
}

static void recovery_left(const cell_t *c, int64_t out_slot) {
  if (c->recovery_window < 0) return;
  tb.recovery_left[c->recovery_window][recovery_late(c->recovery_window, out_slot)]++;
}

int tb_recovery_offered(int window) {
  return window >= 0 && window < tb.recovery_count ? (int)tb.recovery_offered[window] : 0;
}

/* Cells of the window that left the fabric, or the ideal switch, before its
 * end plus allowance slots */
int tb_recovery_delivered(int window, int allowance, int ideal) {
  long total = 0;
  if (window < 0 || window >= tb.recovery_count) return 0;
  for (int n = 0; n <= allowance && n < RECOVERY_LATE - 1; n++)
    total += ideal ? tb.recovery_ideal[window][n] : tb.recovery_left[window][n];
  return (int)total;
}

/* TRAFFIC */

static int draw_dest(int src) { return rsf_draw_dest(&tb.rng, tb.pattern, src, tb.ports); }

static int draw_tc(void) { return rsf_draw_tc(&tb.rng, tb.tc_mask); }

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
          s->idle = rsf_geometric(&tb.rng, 16.0 * (1.0 - tb.load) / tb.load);
        }
      }
    }
    if (dest < 0) continue;

    int offered = 1;
    uint32_t id;
    if (tb.mc_group_count > 0 && uniform01() < tb.mc_fraction) {
      int group = tb.mc_group_first + below(tb.mc_group_count);
      id = new_cell_of(p, 0, draw_tc(), TB_FAULT_NONE, 1, group);
      offered = popcount64(lookup_map(p, group));
    } else {
      id = new_cell(p, dest, draw_tc(), TB_FAULT_NONE);
    }
    cell_t *c = &tb.cells[id & (FLIGHT - 1)];
    c->gen_slot = slot;
    if (slot >= tb.window_start && slot < tb.window_end) tb.window_offered += offered;
    if (!c->mcast) recovery_offer(c, slot);
  }
}

int tb_send_cell(int src, int dest, int tc, int fault) {
  uint32_t id = new_cell(src, dest, tc, fault);
  if (fault) tb.fault_sent[fault]++;
  return (int)id;
}

int tb_send_mcast(int src, int group, int tc) {
  return (int)new_cell_of(src, 0, tc, TB_FAULT_NONE, 1, group & (GROUPS - 1));
}

/* MULTICAST SETTINGS */

void tb_mc_set_traffic(double fraction, int group_first, int group_count) {
  tb.mc_fraction = fraction;
  tb.mc_group_first = group_first;
  tb.mc_group_count = group_count;
}

void tb_mc_set_map(int group, int low, int high) {
  tb.group_map[group & (GROUPS - 1)] = rsf_group_map(low, high);
}

/* A random map of fanout ports among the built ones, or of fanout ports of one OM
 * when om is not negative. */
void tb_mc_random_map(int group, int fanout, int om) {
  int first = om < 0 ? 0 : om * tb.ports_per_module;
  int span = om < 0 ? tb.ports : tb.ports_per_module;
  uint64_t map = 0;
  if (fanout > span) fanout = span;
  while (popcount64(map) < fanout) map |= 1ull << (first + below(span));
  tb.group_map[group & (GROUPS - 1)] = map;
}

int tb_mc_map_word(int group, int word) { return (int)(uint32_t)(tb.group_map[group & (GROUPS - 1)] >> (32 * (word & 1))); }

/* Paths as the ingress lookup sees them. A direct link that leaves service
 * makes every copy toward its OM of a cell generated before it removable. */
void tb_mc_set_direct(int im, int om, int up) {
  if (tb.direct_up[im][om] && !up) tb.direct_down_id[im][om] = tb.next_id;
  if (up) tb.direct_down_id[im][om] = NO_ID;
  tb.direct_up[im][om] = up;
}

void tb_mc_set_om(int om, int up) { tb.om_up[om] = up; }

/* Cells of the group stop at the head of their line cards until the hold ends. */
void tb_mc_hold_group(int group) { tb.held_group = group; }

/* Group of the cell at the head of a line card, -1 for unicast or none */
int tb_mc_front_group(int port) {
  cell_t *c;
  if (!rsf_fifo_count(&tb.line[port])) return -1;
  c = cell_of(fifo_front(&tb.line[port]));
  return c && c->mcast ? c->group : -1;
}

/* Accepted cells of the group that still owe a copy */
int tb_mc_group_pending(int group) {
  int count = 0;
  for (int k = 0; k < (int)MC_POOL; k++) {
    cell_t *c;
    if (!tb.pool[k].pending) continue;
    c = cell_of(tb.pool[k].id);
    if (c && c->mcast && c->pool == k && c->group == group) count++;
  }
  return count;
}

int tb_mc_line_cells(int group) {
  int count = 0;
  for (int p = 0; p < tb.ports; p++)
    for (int k = 0; k < rsf_fifo_count(&tb.line[p]); k++) {
      cell_t *c = cell_of(rsf_fifo_at(&tb.line[p], k));
      if (c && c->mcast && (group < 0 || c->group == group)) count++;
    }
  return count;
}

int tb_mc_count(int which) {
  switch (which) {
    case TB_MC_CELLS: return (int)tb.mc_cells;
    case TB_MC_COPIES_EXPECTED: return (int)tb.mc_copies_expected;
    case TB_MC_COPIES_DELIVERED: return (int)tb.mc_copies_delivered;
    case TB_MC_COPIES_LOST: return (int)tb.mc_copies_lost;
    case TB_MC_COPIES_REMOVED: return (int)tb.mc_copies_removed;
    case TB_MC_NO_PATH_CELLS: return (int)tb.mc_nopath_cells;
    case TB_MC_CELLS_PENDING: return (int)tb.mc_cells_pending;
    case TB_MC_OM_COPIES_REMOVED: return (int)tb.mc_om_copies_removed;
    case TB_MC_OM_CELLS: return (int)tb.mc_om_cells;
    default: return -1;
  }
}

/* Copies of one cell still expected, by port, low and high word */
int tb_mc_pending(int id, int word) {
  cell_t *c = cell_of((uint32_t)id);
  if (!c || !c->mcast || c->pool < 0) return 0;
  return (int)(uint32_t)(tb.pool[c->pool].pending >> (32 * (word & 1)));
}

int tb_mc_looked_up(int id, int word) {
  cell_t *c = cell_of((uint32_t)id);
  if (!c || !c->mcast || c->pool < 0) return 0;
  return (int)(uint32_t)(tb.pool[c->pool].map >> (32 * (word & 1)));
}

/* A cell at its line card or inside the fabric, or a multicast cell with copies owed */
int tb_cell_in_flight(int id) {
  cell_t *c = cell_of((uint32_t)id);
  if (!c) return 0;
  if (c->mcast && c->pool >= 0) return tb.pool[c->pool].pending != 0;
  return c->state == CELL_QUEUED || c->state == CELL_ACCEPTED;
}

/* INGRESS SIDE */

int tb_line_backlog(int port) { return rsf_fifo_count(&tb.line[port]); }

int tb_source_beat(int port, int beat, svBitVecVal *data, svBit *last) {
  uint8_t bytes[CELL_BYTES];
  cell_t *c;

  if (!rsf_fifo_count(&tb.line[port])) return 0;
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
  if (!rsf_fifo_count(&tb.line[port])) return 0;
  c = cell_of(fifo_front(&tb.line[port]));
  if (c->mcast && c->group == tb.held_group) return 0;
  return c->fault == TB_FAULT_EARLY_LAST ? 2 : 4;
}

void tb_source_done(int port, long long cycle) {
  cell_t *c = cell_of(fifo_front(&tb.line[port]));
  int64_t slot = cycle / 4;

  rsf_fifo_pop(&tb.line[port]);
  c->accept_cycle = cycle;
  if (c->fault) {
    c->state = CELL_FREE;
    tb.expected_drops++;
    return;
  }
  if (c->mcast) {
    uint64_t map = lookup_map(c->src, c->group);
    if (!map) {
      c->state = CELL_FREE;
      tb.expected_drops++;
      tb.mc_nopath_cells++;
      return;
    }
    c->pool = pool_take(c->id);
    if (c->pool < 0) {
      c->state = CELL_FREE;
      return;
    }
    c->state = CELL_ACCEPTED;
    tb.accepted++;
    tb.mc_cells++;
    tb.per_port_in[c->src]++;
    c->measured = c->gen_slot >= tb.window_start && c->gen_slot < tb.window_end;

    /* one copy per port, each queued in its own flow and its own shadow output */
    mc_copies_t *m = &tb.pool[c->pool];
    m->map = m->pending = map;
    for (int j = 0; j < tb.modules; j++)
      if ((map >> (j * tb.ports_per_module)) & ((1ull << tb.ports_per_module) - 1)) tb.mc_om_cells++;
    for (int p = 0; p < tb.ports; p++) {
      if (!((map >> p) & 1)) continue;
      rsf_fifo_push(&tb.flow[c->src][p][tb.class_of_tc[c->tc]], c->id);
      if (tb.shadow_next[p] < slot) tb.shadow_next[p] = slot;
      m->shadow[p] = (int32_t)(tb.shadow_next[p]++ - slot);
      tb.mc_copies_expected++;
    }
    return;
  }

  c->state = CELL_ACCEPTED;
  tb.accepted++;
  tb.per_port_in[c->src]++;
  rsf_fifo_push(&tb.flow[c->src][c->dest][tb.class_of_tc[c->tc]], c->id);

  if (tb.shadow_next[c->dest] < slot) tb.shadow_next[c->dest] = slot;
  c->shadow_slot = tb.shadow_next[c->dest]++;
  c->measured = c->gen_slot >= tb.window_start && c->gen_slot < tb.window_end;
}

/* Cells still waiting at a line card are forgotten, as at a reset. */
void tb_flush_lines(void) {
  for (int p = 0; p < PORTS; p++)
    while (rsf_fifo_count(&tb.line[p])) {
      cell_t *c = cell_of(fifo_front(&tb.line[p]));
      if (c) c->state = CELL_FREE;
      rsf_fifo_pop(&tb.line[p]);
    }
}

/* EGRESS SIDE */

/* Drops every entry of a flow ahead of id: those copies were passed over. */
static void flow_skip_to(rsf_fifo_t *f, uint32_t id, int port) {
  while (rsf_fifo_count(f) && fifo_front(f) != id) {
    cell_t *skipped = cell_of(fifo_front(f));
    rsf_fifo_pop(f);
    if (!skipped) continue;
    if (skipped->mcast) {
      if (skipped->state == CELL_ACCEPTED) mc_write_off(skipped, port);
    } else if (skipped->state == CELL_ACCEPTED) {
      skipped->state = CELL_LOST;
      tb.lost++;
      note_loss(skipped, port);
    }
  }
  if (rsf_fifo_count(f)) rsf_fifo_pop(f);
}

static void measure(const cell_t *c, long long first_cycle, int64_t shadow_slot) {
  double delay, shadow;
  if (!c->measured) return;
  delay = (double)(first_cycle - c->accept_cycle) / 4.0;
  shadow = (double)(shadow_slot - c->accept_cycle / 4);
  if (tb.delay_cells == 0 || delay < tb.delay_min) tb.delay_min = delay;
  if (delay > tb.delay_max) tb.delay_max = delay;
  tb.delay_sum += delay;
  tb.shadow_sum += shadow;
  tb.delay_cells++;
}

static void mc_sink(int port, cell_t *c, int tuser, long long first_cycle) {
  mc_copies_t *m = &tb.pool[c->pool];
  int cls = tb.class_of_tc[c->tc];
  int64_t out_slot = first_cycle / 4;
  int expected_user = 1 << 7 | cls << 6 | c->src;

  if (!((m->map >> port) & 1)) {
    fail("port %d: multicast cell %u of group %d left outside its map %016llx", port, c->id, c->group,
         (unsigned long long)m->map);
    return;
  }
  if ((m->delivered >> port) & 1) {
    fail("port %d: multicast cell %u left twice", port, c->id);
    return;
  }
  if (!((m->pending >> port) & 1)) {
    fail("port %d: multicast cell %u from port %d arrived after a later cell of its flow", port, c->id,
         c->src);
    return;
  }
  if (tuser != expected_user)
    fail("port %d: multicast cell %u tuser %02x, expected %02x", port, c->id, tuser, expected_user);

  flow_skip_to(&tb.flow[c->src][port][cls], c->id, port);
  m->pending &= ~(1ull << port);
  m->delivered |= 1ull << port;
  tb.mc_copies_delivered++;
  if (out_slot >= tb.window_start && out_slot < tb.window_end) tb.window_delivered++;
  measure(c, first_cycle, c->accept_cycle / 4 + m->shadow[port]);
  mc_release(c);
}

void tb_sink_cell(int port, const svBitVecVal *data, int tuser, long long first_cycle) {
  uint8_t seen[CELL_BYTES];
  uint8_t expected[CELL_BYTES];
  uint32_t id;
  cell_t *c;
  int cls;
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
  if (c->state != CELL_ACCEPTED || (c->mcast && c->pool < 0)) {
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

  if (c->mcast) {
    mc_sink(port, c, tuser, first_cycle);
    return;
  }

  if (port != c->dest) fail("cell %u for port %d left on port %d", id, c->dest, port);

  cls = tb.class_of_tc[c->tc];
  if (tuser != (cls << 6 | c->src))
    fail("port %d: cell %u tuser %02x, expected %02x", port, id, tuser, cls << 6 | c->src);

  /* order per source, output port and class, multicast copies included */
  flow_skip_to(&tb.flow[c->src][c->dest][cls], id, c->dest);

  c->state = CELL_FREE;
  tb.delivered++;
  if (out_slot >= tb.window_start && out_slot < tb.window_end) tb.window_delivered++;
  recovery_left(c, out_slot);
  measure(c, first_cycle, c->shadow_slot);
}

/* Cells accepted and not delivered are lost from here on. */
int tb_close_flows(void) {
  long missing = 0;
  for (int s = 0; s < PORTS; s++)
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) {
        rsf_fifo_t *f = &tb.flow[s][d][k];
        while (rsf_fifo_count(f)) {
          cell_t *c = cell_of(fifo_front(f));
          rsf_fifo_pop(f);
          if (!c || c->state != CELL_ACCEPTED) continue;
          if (c->mcast) {
            long lost_before = tb.mc_copies_lost;
            mc_write_off(c, d);
            missing += tb.mc_copies_lost - lost_before;
          } else {
            c->state = CELL_LOST;
            tb.lost++;
            note_loss(c, d);
            missing++;
          }
        }
      }
  return (int)missing;
}

/* Forget every cell inside the fabric, as a reset does. */
void tb_restart(void) {
  tb_flush_lines();
  for (int s = 0; s < PORTS; s++)
    for (int d = 0; d < PORTS; d++)
      for (int k = 0; k < CLASSES; k++) {
        rsf_fifo_t *f = &tb.flow[s][d][k];
        while (rsf_fifo_count(f)) {
          cell_t *c = cell_of(fifo_front(f));
          if (c) c->state = CELL_FREE;
          rsf_fifo_pop(f);
        }
      }
  for (uint32_t k = 0; k < FLIGHT; k++) tb.cells[k].state = CELL_FREE;
  memset(tb.shadow_next, 0, sizeof tb.shadow_next);

  /* reset empties the multicast table and puts every path back in service */
  memset(tb.group_map, 0, sizeof tb.group_map);
  pool_reset();
  reset_paths();
  tb.mc_cells = tb.mc_copies_expected = tb.mc_copies_delivered = tb.mc_copies_lost = 0;
  tb.mc_copies_removed = tb.mc_nopath_cells = tb.mc_om_copies_removed = tb.mc_om_cells = 0;
  tb.held_group = -1;
  tb.lost_in_failed_cm = tb.lost_elsewhere = 0;
  tb.generated = tb.accepted = tb.delivered = tb.lost = tb.expected_drops = 0;
  memset(tb.fault_sent, 0, sizeof tb.fault_sent);
  memset(tb.per_port_out, 0, sizeof tb.per_port_out);
  memset(tb.per_port_lost, 0, sizeof tb.per_port_lost);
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

int tb_port_lost(int port) { return (int)tb.per_port_lost[port]; }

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

/* CLASS PRIORITY MODEL */

/* One OM fed by every port under the class test traffic. Each port's line card
 * draws class 0 at rate0 / modules and class 1 at rate1 / modules cells a slot,
 * queues class 1 up to class1_queue cells and hands the driver one cell a slot,
 * class 0 first, while it holds fewer than two.
 *
 * Ingress follows the admission rule of the ingress port: two cell buffers per
 * port, at most one admission a slot, class-blind, with the reservation and the
 * shared pool of the reset settings and the free rows of the fullest group
 * taken as an even share. The overloaded OM holds class 1 in xoff, so the input
 * buffer fills with class 1, its ports stop admitting, and class 0 waits at the
 * line card behind them until xoff clears. This ingress wait is what takes the
 * busy fraction from about 0.94 down to about 0.91 in the layout build, and a
 * model that feeds class 0 straight into the input buffer misses it.
 *
 * The rest follows the slot pipeline. An admitted cell enters PV two slots
 * later, and its row and its port's count are freed at the read, three slots
 * after the decision. The fill takes one cell per IM, class 0 first, class 1
 * only out of xoff. The OM grants one bulk of y cells a slot (threshold mode,
 * one iteration) from its pointer among the IMs whose open count reaches y,
 * class 0 first. Decisions of slot S are counted in the class occupancy from
 * S + 8, and xoff of slot S reaches the decisions of S + 2. Each port reads at
 * most one cell a slot, class 0 first, into a four-cell FIFO, and a read takes
 * three slots. Returns the busy fraction of the OM's ports after the warm-up. */
#define BUSY_PORTS 8
#define BUSY_FIFO 4
#define BUSY_READ_SLOTS 3
#define BUSY_ENQ_SLOTS 2
#define BUSY_FREE_SLOTS 3
#define BUSY_FLIGHT 16
#define BUSY_ARRIVALS 16
#define BUSY_QUEUE 4096

typedef struct {
  int port[BUSY_QUEUE];
  int ready[BUSY_QUEUE];
  unsigned head, tail;
} busy_queue_t;

static busy_queue_t busy_im[MODULES][CLASSES];

double tb_class_busy_model(int modules, int ports, int y, int xoff_on, int xoff_off, double rate0, double rate1,
                           int class1_queue, int ib_cells, int ib_reserve, int ib_shift, int warm, int slots,
                           int seed) {
  uint64_t rng = (uint64_t)seed * 0x9e3779b97f4a7c15ull + 7;
  int sources = modules * ports;
  int pending[PORTS][CLASSES] = {{0}};
  int line[PORTS][2];
  int line_count[PORTS] = {0};
  int buffer[PORTS][2];
  int buffer_count[PORTS] = {0};
  int own[PORTS] = {0};
  int used[MODULES] = {0};
  int freed[BUSY_FLIGHT][PORTS];
  int queued[BUSY_PORTS][CLASSES] = {{0}};
  int fifo_ready[BUSY_PORTS][BUSY_FIFO];
  int fifo_count[BUSY_PORTS] = {0};
  int flight[BUSY_FLIGHT][BUSY_ARRIVALS][2];  /* class and port, by count slot modulo BUSY_FLIGHT */
  int flight_count[BUSY_FLIGHT] = {0};
  int xoff_seen[3] = {0, 0, 0};            /* xoff of slots S, S-1 and S-2 */
  int occupancy1 = 0;
  int xoff = 0;
  int grant_pointer = 0;
  long busy = 0;

  if (ports > BUSY_PORTS || modules > MODULES || modules + y > BUSY_ARRIVALS || ib_cells > BUSY_QUEUE) return -1.0;
  memset(busy_im, 0, sizeof busy_im);
  memset(freed, 0, sizeof freed);
  for (int s = 0; s < slots; s++) {
    int now = s % BUSY_FLIGHT;
    int count_slot = (s + 8) % BUSY_FLIGHT;
    int free_slot = (s + BUSY_FREE_SLOTS) % BUSY_FLIGHT;
    int available[MODULES][CLASSES];

    /* OM arrivals and IM rows freed in this slot */
    for (int k = 0; k < flight_count[now]; k++) {
      queued[flight[now][k][1]][flight[now][k][0]]++;
      if (flight[now][k][0]) occupancy1++;
    }
    flight_count[now] = 0;
    for (int p = 0; p < sources; p++) {
      own[p] -= freed[now][p];
      used[p / ports] -= freed[now][p];
      freed[now][p] = 0;
    }

    if (occupancy1 >= xoff_on) xoff = 1;
    else if (occupancy1 <= xoff_off) xoff = 0;
    xoff_seen[2] = xoff_seen[1];
    xoff_seen[1] = xoff_seen[0];
    xoff_seen[0] = xoff;

    /* admission, then the port takes the next cell from its line card */
    for (int p = 0; p < sources; p++) {
      int i = p / ports;
      if (buffer_count[p] > 0) {
        int shared_free = ib_cells - ports * ib_reserve - ports - used[i];
        int rows = (ib_cells - used[i]) / ports;
        int admit = own[p] < ib_reserve ? rows > 2 * ports
                                         : shared_free > 0 && own[p] - ib_reserve < (shared_free >> ib_shift) &&
                                               rows > 2 * ports + ib_reserve;
        if (admit) {
          busy_queue_t *q = &busy_im[i][buffer[p][0]];
          q->port[q->tail % BUSY_QUEUE] = p;
          q->ready[q->tail % BUSY_QUEUE] = s + BUSY_ENQ_SLOTS;
          q->tail++;
          own[p]++;
          used[i]++;
          buffer[p][0] = buffer[p][1];
          buffer_count[p]--;
        }
      }
      if (buffer_count[p] < 2 && line_count[p] > 0) {
        buffer[p][buffer_count[p]++] = line[p][0];
        line[p][0] = line[p][1];
        line_count[p]--;
      }
    }

    /* line cards */
    for (int p = 0; p < sources; p++) {
      if (rsf_uniform01(&rng) < rate0 / modules) pending[p][0]++;
      if (rsf_uniform01(&rng) < rate1 / modules &&
          pending[p][1] < class1_queue)
        pending[p][1]++;
      if (line_count[p] < 2)
        for (int c = 0; c < CLASSES; c++)
          if (pending[p][c] > 0) {
            pending[p][c]--;
            line[p][line_count[p]++] = c;
            break;
          }
    }

    /* fill and bulk of this slot */
    for (int i = 0; i < modules; i++)
      for (int c = 0; c < CLASSES; c++) {
        busy_queue_t *q = &busy_im[i][c];
        available[i][c] = 0;
        for (unsigned h = q->head; h != q->tail && q->ready[h % BUSY_QUEUE] <= s; h++) available[i][c]++;
      }
    for (int i = 0; i < modules; i++) {
      int fill = available[i][0] > 0 ? 0 : !xoff_seen[2] && available[i][1] > 0 ? 1 : -1;
      if (fill >= 0) {
        available[i][fill]--;
        freed[free_slot][busy_im[i][fill].port[busy_im[i][fill].head++ % BUSY_QUEUE]]++;
        flight[count_slot][flight_count[count_slot]][0] = fill;
        flight[count_slot][flight_count[count_slot]++][1] = rsf_below(&rng, ports);
      }
    }
    for (int k = 0; k < modules; k++) {
      int i = (grant_pointer + k) % modules;
      if (available[i][0] + (xoff_seen[2] ? 0 : available[i][1]) < y) continue;
      for (int n = 0; n < y; n++) {
        int c = available[i][0] > 0 ? 0 : 1;
        available[i][c]--;
        freed[free_slot][busy_im[i][c].port[busy_im[i][c].head++ % BUSY_QUEUE]]++;
        flight[count_slot][flight_count[count_slot]][0] = c;
        flight[count_slot][flight_count[count_slot]++][1] = rsf_below(&rng, ports);
      }
      grant_pointer = (i + 1) % modules;
      break;
    }

    /* egress: send one cell, then read one */
    for (int l = 0; l < ports; l++) {
      if (fifo_count[l] > 0 && fifo_ready[l][0] <= s) {
        if (s >= warm) busy++;
        fifo_count[l]--;
        memmove(fifo_ready[l], fifo_ready[l] + 1, (size_t)fifo_count[l] * sizeof fifo_ready[l][0]);
      }
      if (fifo_count[l] < BUSY_FIFO && (queued[l][0] > 0 || queued[l][1] > 0)) {
        int c = queued[l][0] > 0 ? 0 : 1;
        queued[l][c]--;
        if (c) occupancy1--;
        fifo_ready[l][fifo_count[l]++] = s + BUSY_READ_SLOTS;
      }
    }
  }
  return slots > warm ? (double)busy / ((double)ports * (slots - warm)) : -1.0;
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

/* REGISTERS OF THE MULTICAST AND FAULT TESTS */

#include "../../include/rsf_regs.h"

int tb_fx_reg(int which, int index) {
  unsigned module = (unsigned)index / (unsigned)tb.ports_per_module;
  unsigned lport = (unsigned)index % (unsigned)tb.ports_per_module;
  switch (which) {
    case TB_REG_MC_LOW: return (int)RSF_ADDR_MC((unsigned)index, RSF_MC_WORD_LOW);
    case TB_REG_MC_HIGH: return (int)RSF_ADDR_MC((unsigned)index, RSF_MC_WORD_HIGH);
    case TB_REG_EG_LOST: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_LOST);
    case TB_REG_EG_REORDERED: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_REORDERED);
    case TB_REG_EG_CRC_DROPS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_CRC_DROPS);
    case TB_REG_OB_FREE_ROWS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_FREE_ROWS);
    case TB_REG_OB_QUEUED_CELLS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_QUEUED_CELLS);
    case TB_REG_OB_XOFF: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_XOFF);
    case TB_REG_OB_ECC_CORRECTED: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_ECC_CORRECTED);
    case TB_REG_OB_ECC_DROPS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_ECC_DROPS);
    case TB_REG_OB_PARITY_ERRORS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_PARITY_ERRORS);
    case TB_REG_OB_CRC_DROPS:
      return (int)RSF_ADDR_OM((unsigned)index / 16u, RSF_OM_UNIT_OB, RSF_OB_CRC_DROPS((unsigned)index % 16u));
    case TB_REG_OB_LINK_ERRORS:
      return (int)RSF_ADDR_OM((unsigned)index / 16u, RSF_OM_UNIT_OB, RSF_OB_LINK_ERRORS((unsigned)index % 16u));
    case TB_REG_TX_ECC_CORRECTED: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, RSF_TX_ECC_CORRECTED);
    case TB_REG_TX_ECC_DROPS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_TX, RSF_TX_ECC_DROPS);
    case TB_REG_IB_PARITY_ERRORS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_PARITY_ERRORS);
    case TB_REG_IB_STATUS: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_STATUS);
    case TB_REG_IA_MSG_PARITY: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IA, RSF_IA_MSG_PARITY_ERRORS);
    case TB_REG_OA_MSG_PARITY: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OA, RSF_OA_MSG_PARITY_ERRORS);
    case TB_REG_CM_FORWARDED: return (int)RSF_ADDR_CM((unsigned)index, RSF_CM_CELLS_FORWARDED);
    case TB_REG_IRQ_STATUS: return (int)RSF_ADDR_GLOBAL(RSF_IRQ_STATUS);
    case TB_REG_IRQ_ENABLE: return (int)RSF_ADDR_GLOBAL(RSF_IRQ_ENABLE);
    case TB_REG_CM_ACTIVE: return (int)RSF_ADDR_FM(RSF_FM_CM_ACTIVE);
    case TB_REG_CM_TRIPPED: return (int)RSF_ADDR_FM(RSF_FM_CM_TRIPPED);
    case TB_REG_DIRECT_TRIPPED: return (int)RSF_ADDR_FM(index < 4 ? RSF_FM_DIRECT_TRIPPED_LO : RSF_FM_DIRECT_TRIPPED_HI);
    case TB_REG_ERR_WINDOW: return (int)RSF_ADDR_FM(RSF_FM_ERR_WINDOW);
    case TB_REG_ERR_THRESHOLD: return (int)RSF_ADDR_FM(RSF_FM_ERR_THRESHOLD);
    case TB_REG_FIRST_ERROR: return (int)RSF_ADDR_FM(RSF_FM_FIRST_ERROR);
    case TB_REG_LOG_COUNT: return (int)RSF_ADDR_FM(RSF_FM_LOG_COUNT);
    case TB_REG_LOG: return (int)RSF_ADDR_FM(RSF_FM_LOG((unsigned)index));
    case TB_REG_CM_MASK: return (int)RSF_ADDR_FM(RSF_FM_CM_MASK);
    case TB_REG_DIRECT_ACTIVE:
      return (int)RSF_ADDR_FM(index < 4 ? RSF_FM_DIRECT_ACTIVE_LO : RSF_FM_DIRECT_ACTIVE_HI);
    case TB_REG_IB_MC_NO_PATH: return (int)RSF_ADDR_IM((unsigned)index, RSF_IM_UNIT_IB, RSF_IB_MC_NO_PATH);
    case TB_REG_OB_ROWS_ACCOUNTED: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_ROWS_ACCOUNTED);
    case TB_REG_OB_MCAST_CELLS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_MCAST_CELLS);
    case TB_REG_OB_MCAST_COPIES: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_MCAST_COPIES);
    case TB_REG_OB_MCAST_LOST: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_MCAST_LOST);
    case TB_REG_OB_MCAST_REORDERED: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_MCAST_REORDERED);
    case TB_REG_OB_MCAST_RESYNCS: return (int)RSF_ADDR_OM((unsigned)index, RSF_OM_UNIT_OB, RSF_OB_MCAST_RESYNCS);
    case TB_REG_EG_STALLS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_STALLS);
    case TB_REG_EG_STALL_DROPS: return (int)RSF_ADDR_EGRESS(module, lport, RSF_EG_STALL_DROPS);
    case TB_REG_STALL_SLOTS: return (int)RSF_ADDR_GLOBAL(RSF_STALL_SLOTS);
    default: return -1;
  }
}

/* FAULTS */

/* A cell seen entering a CM, by the cell number in its payload */
void tb_fx_cm_cell(int id, int cm) {
  cell_t *c = cell_of((uint32_t)id);
  if (c) c->cms_entered |= (uint8_t)(1u << cm);
}

void tb_fx_fail_cm(int cm) { tb.failed_cm = cm; }

int tb_fx_loss(int inside) { return (int)(inside ? tb.lost_in_failed_cm : tb.lost_elsewhere); }
