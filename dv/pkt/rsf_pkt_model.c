#include "rsf_pkt_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#define PORTS 64
#define CLASSES 2
#define GROUPS 1024
#define BEAT_BYTES 16
#define CELL_BYTES 128
#define HEADER_BYTES 16
#define PAYLOAD_BYTES 112
#define MIN_BYTES 64
#define MAX_BYTES 9216
#define MAX_CELLS ((MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES)
#define TABLE (1u << 18)
#define MAX_ERRORS_SHOWN 20
#define NO_ID (-1)

/* Line rate of 50 Gb/s in bytes per 2.2 ns cycle */
#define LINE_BYTES_PER_CYCLE 13.75

enum { FRAME_FREE, FRAME_QUEUED, FRAME_SENDING, FRAME_ACCEPTED, FRAME_DROPPED };

typedef struct {
  int state;
  int src;
  int tc;
  int cls;
  int mcast;
  int dest;                    /* output port, or group */
  int fault;                   /* first fault of the packets in the frame */
  int open;                    /* tlast left off: the next packet joins this frame */
  int length;
  int capacity;
  uint8_t *bytes;
  int number;                  /* packet number given at segmentation */
  uint64_t map;                /* ports expected to deliver */
  uint64_t pending;            /* ports not yet delivered or written off */
  int64_t gen_cycle;
  int64_t accept_cycle;
  int measured;
} frame_t;

typedef struct {
  int *ids;
  unsigned head, tail, size;
} fifo_t;

typedef struct {
  int burst_left;
  int64_t next_cycle;          /* bursty: next packet of the burst, or end of the idle gap */
  int dest;
} source_t;

typedef struct {
  int bytes;
  uint8_t data[MAX_BYTES + 2 * BEAT_BYTES];
  int64_t first_cycle;
} sink_t;

typedef struct {
  int state;                   /* RA_IDLE, RA_OPEN, RA_BROKEN */
  int number;
  int next_index;
  int reason;                  /* of a broken packet */
  int cells;
  int bytes;
  uint8_t data[MAX_CELLS * PAYLOAD_BYTES];
  int64_t first_cycle;
} context_t;

enum { RA_IDLE, RA_OPEN, RA_BROKEN };

static struct {
  uint64_t rng;
  int ports;
  int modules;
  int ports_per_module;

  int pattern;
  int bursty;
  double load;
  int tc_mask;
  int size_min, size_max;
  int class_of_tc[8];
  int64_t window_start, window_end;

  double mc_fraction;
  int mc_group_first, mc_group_count;
  uint64_t group_map[GROUPS];

  int next_id;
  frame_t *frames;
  fifo_t line[PORTS];
  int sending[PORTS];          /* frame on the wire at each source, or NO_ID */
  int sent_bytes[PORTS];
  source_t source[PORTS];
  int number[PORTS][CLASSES];
  fifo_t flow[PORTS][PORTS][CLASSES];
  sink_t sink[PORTS];

  long errors;
  int quiet;
  long long count[PKT_COUNTS];
  long long drops[PKT_DROPS];
  long long per_port_out[PORTS];
  double latency_sum, latency_max;
  long long latency_packets;
} pm;

/* Reassembly reference for one egress port */
static struct {
  int timeout;
  int bound;
  context_t context[PORTS][CLASSES];
  int out_src[4096], out_cls[4096], out_bytes[4096];
  uint8_t *out_data[4096];
  unsigned out_head, out_tail;
  int out_beat;
  long long drops[PKT_DROPS];
  int open_cells;
} ra;

static void error(const char *what, int a, int b, int c) {
  pm.errors++;
  if (!pm.quiet && pm.errors <= MAX_ERRORS_SHOWN) printf("ERROR model: %s (%d %d %d)\n", what, a, b, c);
}

/* RANDOM NUMBERS */

static uint64_t splitmix(uint64_t *state) {
  uint64_t z = (*state += 0x9e3779b97f4a7c15ull);
  z = (z ^ (z >> 30)) * 0xbf58476d1ce4e5b9ull;
  z = (z ^ (z >> 27)) * 0x94d049bb133111ebull;
  return z ^ (z >> 31);
}

static double uniform01(void) { return (double)(splitmix(&pm.rng) >> 11) * (1.0 / 9007199254740992.0); }

static int below(int n) { return n <= 1 ? 0 : (int)(splitmix(&pm.rng) % (uint64_t)n); }

int pkt_random(int n) { return below(n); }

static int geometric(double mean) {
  double stay = mean / (1.0 + mean);
  int count = 0;
  while (uniform01() < stay) count++;
  return count;
}

static int popcount64(uint64_t x) {
  int count = 0;
  for (; x; x &= x - 1) count++;
  return count;
}

/* FIFOS */

static void fifo_push(fifo_t *f, int id) {
  if (f->tail - f->head == f->size) {
    unsigned size = f->size ? 2 * f->size : 16;
    int *ids = (int *)malloc(size * sizeof *ids);
    for (unsigned i = 0; i < f->size; i++) ids[i] = f->ids[(f->head + i) & (f->size - 1)];
    free(f->ids);
    f->tail -= f->head;
    f->head = 0;
    f->ids = ids;
    f->size = size;
  }
  f->ids[f->tail++ & (f->size - 1)] = id;
}

static int fifo_count(const fifo_t *f) { return (int)(f->tail - f->head); }

static int fifo_at(const fifo_t *f, int i) { return f->ids[(f->head + (unsigned)i) & (f->size - 1)]; }

static int fifo_pop(fifo_t *f) { return f->ids[f->head++ & (f->size - 1)]; }

static void fifo_clear(fifo_t *f) { f->head = f->tail = 0; }

/* FRAMES */

static frame_t *frame(int id) { return &pm.frames[(unsigned)id & (TABLE - 1)]; }

static void frame_release(int id) {
  frame_t *f = frame(id);
  free(f->bytes);
  memset(f, 0, sizeof *f);
}

static void frame_append(frame_t *f, int length, int id) {
  if (f->length + length > f->capacity) {
    f->capacity = f->length + length;
    f->bytes = (uint8_t *)realloc(f->bytes, (size_t)f->capacity);
  }

  /* Bytes 0 and 1 of every packet carry its id, so a delivered packet names its source */
  for (int i = 0; i < length; i++) {
    uint8_t value = (uint8_t)splitmix(&pm.rng);
    if (i == 0) value = (uint8_t)id;
    if (i == 1) value = (uint8_t)(id >> 8);
    f->bytes[f->length + i] = value;
  }
  f->length += length;
}

static int packet_length(int fault) {
  if (fault == PKT_FAULT_SHORT) return 1 + below(MIN_BYTES - 1);
  if (fault == PKT_FAULT_LONG) return MAX_BYTES + 1 + below(4 * BEAT_BYTES);
  if (fault == PKT_FAULT_NO_LAST) {
    int length = pm.size_min + below(pm.size_max - pm.size_min + 1);
    return (length + BEAT_BYTES - 1) / BEAT_BYTES * BEAT_BYTES;
  }
  return pm.size_min + below(pm.size_max - pm.size_min + 1);
}

/* A packet after one sent without tlast joins that frame, which keeps the first header. */
static int queue_packet(int src, int dest, int tc, int mcast, int length, int fault, int64_t cycle) {
  fifo_t *line = &pm.line[src];
  int last = fifo_count(line) ? fifo_at(line, fifo_count(line) - 1) : NO_ID;
  int id;
  frame_t *f;

  pm.count[PKT_GENERATED]++;
  if (last != NO_ID && frame(last)->open) {
    id = last;
    f = frame(id);
    f->open = fault == PKT_FAULT_NO_LAST;
    frame_append(f, length, pm.next_id++);
    return id;
  }

  id = pm.next_id++;
  f = frame(id);
  if (f->state != FRAME_FREE) {
    error("frame table overflow", id, src, 0);
    frame_release(id);
  }
  f->state = FRAME_QUEUED;
  f->src = src;
  f->tc = tc;
  f->cls = pm.class_of_tc[tc & 7];
  f->mcast = mcast;
  f->dest = dest;
  f->fault = fault;
  f->open = fault == PKT_FAULT_NO_LAST;
  f->gen_cycle = cycle;
  f->measured = cycle >= pm.window_start && cycle < pm.window_end;
  frame_append(f, length, id);
  fifo_push(line, id);
  return id;
}

/* SETTINGS */

void pkt_init(int seed, int modules, int ports_per_module) {
  for (int p = 0; p < PORTS; p++) {
    free(pm.line[p].ids);
    for (int q = 0; q < PORTS; q++)
      for (int c = 0; c < CLASSES; c++) free(pm.flow[p][q][c].ids);
  }
  if (pm.frames)
    for (unsigned i = 0; i < TABLE; i++) free(pm.frames[i].bytes);
  free(pm.frames);
  memset(&pm, 0, sizeof pm);
  pm.rng = 0x5eed0000ull + (uint64_t)seed;
  pm.modules = modules;
  pm.ports_per_module = ports_per_module;
  pm.ports = modules * ports_per_module;
  pm.frames = (frame_t *)calloc(TABLE, sizeof *pm.frames);
  pm.tc_mask = 1;
  pm.size_min = MIN_BYTES;
  pm.size_max = MAX_BYTES;
  pm.window_end = -1;
  for (int p = 0; p < PORTS; p++) pm.sending[p] = NO_ID;
}

void pkt_set_traffic(int pattern, int bursty, double load, int tc_mask, int size_min, int size_max) {
  pm.pattern = pattern;
  pm.bursty = bursty;
  pm.load = load;
  pm.tc_mask = tc_mask ? tc_mask : 1;
  pm.size_min = size_min < 1 ? MIN_BYTES : size_min;
  pm.size_max = size_max < pm.size_min ? pm.size_min : size_max;
  memset(pm.source, 0, sizeof pm.source);
}

void pkt_set_class_map(int class_map) {
  for (int t = 0; t < 8; t++) pm.class_of_tc[t] = (class_map >> t) & 1;
}

void pkt_set_window(long long start_cycle, long long end_cycle) {
  pm.window_start = start_cycle;
  pm.window_end = end_cycle;
}

void pkt_mc_set_traffic(double fraction, int group_first, int group_count) {
  pm.mc_fraction = fraction;
  pm.mc_group_first = group_first;
  pm.mc_group_count = group_count;
}

void pkt_mc_set_map(int group, int low, int high) {
  pm.group_map[group & (GROUPS - 1)] = (uint64_t)(uint32_t)low | (uint64_t)(uint32_t)high << 32;
}

void pkt_mc_random_map(int group, int fanout) {
  uint64_t map = 0;
  if (fanout > pm.ports) fanout = pm.ports;
  while (popcount64(map) < fanout) map |= 1ull << below(pm.ports);
  pm.group_map[group & (GROUPS - 1)] = map;
}

/* TRAFFIC */

static int draw_dest(int src) {
  int n = pm.ports;
  switch (pm.pattern) {
    case PKT_PATTERN_TRANS_DIAGONAL:
      if (uniform01() < 0.5) return src;
      return (src + 1 + below(n - 1)) % n;
    case PKT_PATTERN_BI_DIAGONAL:
      return uniform01() < 2.0 / 3.0 ? src : (src + 1) % n;
    case PKT_PATTERN_SPREAD:
      return (src + 1 + below(n - 1)) % n;
    default:
      return below(n);
  }
}

static int draw_tc(void) {
  int tc;
  do tc = below(8);
  while (!((pm.tc_mask >> tc) & 1));
  return tc;
}

static void generate_one(int src, int dest, int64_t cycle) {
  int tc = draw_tc();
  int length = packet_length(PKT_FAULT_NONE);
  int id;
  if (pm.mc_group_count > 0 && uniform01() < pm.mc_fraction) {
    int group = pm.mc_group_first + below(pm.mc_group_count);
    id = queue_packet(src, group, tc, 1, length, PKT_FAULT_NONE, cycle);
  } else {
    id = queue_packet(src, dest, tc, 0, length, PKT_FAULT_NONE, cycle);
  }
  if (frame(id)->measured) pm.count[PKT_WINDOW_OFFERED] += length;
}

/* Bernoulli arrivals per cycle at the mean packet size, or bursts of mean 16 packets to one
 * output at line rate with idle gaps that keep the load. */
void pkt_generate(long long cycle) {
  double mean_bytes = 0.5 * (pm.size_min + pm.size_max);
  double cycles_per_packet = mean_bytes / LINE_BYTES_PER_CYCLE;
  if (pm.load <= 0.0) return;

  for (int p = 0; p < pm.ports; p++) {
    source_t *s = &pm.source[p];
    if (!pm.bursty) {
      if (uniform01() < pm.load / cycles_per_packet) generate_one(p, draw_dest(p), cycle);
      continue;
    }

    if (cycle < s->next_cycle) continue;
    if (s->burst_left == 0) {
      s->burst_left = 1 + geometric(15.0);
      s->dest = draw_dest(p);
    }
    generate_one(p, s->dest, cycle);
    s->burst_left--;
    s->next_cycle = cycle + (int64_t)(cycles_per_packet + 0.5);
    if (s->burst_left == 0)
      s->next_cycle += geometric(16.0 * cycles_per_packet * (1.0 - pm.load) / pm.load);
  }
}

int pkt_send(int src, int dest, int tc, int length, int fault) {
  if (length <= 0 || fault == PKT_FAULT_SHORT || fault == PKT_FAULT_LONG) length = packet_length(fault);
  if (fault == PKT_FAULT_NO_LAST) length = (length + BEAT_BYTES - 1) / BEAT_BYTES * BEAT_BYTES;
  if (fault == PKT_FAULT_DEST) dest = pm.ports + below(1024 - pm.ports);
  return queue_packet(src, dest, tc, 0, length, fault, 0);
}

int pkt_send_mcast(int src, int group, int tc, int length) {
  if (length <= 0) length = packet_length(PKT_FAULT_NONE);
  return queue_packet(src, group & (GROUPS - 1), tc, 1, length, PKT_FAULT_NONE, 0);
}

/* INGRESS */

int pkt_line_backlog(int port) { return fifo_count(&pm.line[port]) + (pm.sending[port] != NO_ID); }

/* The current beat of the frame on the wire at a port. A frame that is still open waits
 * for the packet that closes it. */
int pkt_source_beat(int port, svBitVecVal *data, int *keep, svBit *last, int *dest, int *tc,
                    svBit *mcast) {
  frame_t *f;
  int offset;
  int lanes;

  if (pm.sending[port] == NO_ID) {
    if (!fifo_count(&pm.line[port]) || frame(fifo_at(&pm.line[port], 0))->open) return 0;
    pm.sending[port] = fifo_pop(&pm.line[port]);
    pm.sent_bytes[port] = 0;
    frame(pm.sending[port])->state = FRAME_SENDING;
  }

  f = frame(pm.sending[port]);
  offset = pm.sent_bytes[port];
  lanes = f->length - offset < BEAT_BYTES ? f->length - offset : BEAT_BYTES;
  for (int w = 0; w < BEAT_BYTES / 4; w++) data[w] = 0;
  for (int i = 0; i < lanes; i++) data[i / 4] |= (svBitVecVal)f->bytes[offset + i] << (8 * (i % 4));
  *keep = (int)((1u << lanes) - 1u);
  *last = offset + lanes == f->length;
  *dest = f->dest;
  *tc = f->tc;
  *mcast = (svBit)f->mcast;
  return 1;
}

static int ingress_verdict(const frame_t *f) {
  if (f->length < MIN_BYTES) return PKT_DROP_SHORT;
  if (f->length > MAX_BYTES) return PKT_DROP_LONG;
  if (!f->mcast && f->dest >= pm.ports) return PKT_DROP_HEADER;
  if (f->mcast && (pm.group_map[f->dest & (GROUPS - 1)] & ((pm.ports < 64 ? 1ull << pm.ports : 0ull) - 1)) == 0)
    return PKT_DROP_NO_PATH;
  return -1;
}

static void accept_frame(int id, int64_t cycle) {
  frame_t *f = frame(id);
  f->state = FRAME_ACCEPTED;
  f->accept_cycle = cycle;
  f->number = pm.number[f->src][f->cls];
  pm.number[f->src][f->cls] = (pm.number[f->src][f->cls] + 1) & 0xffff;
  if (f->mcast) {
    uint64_t mask = pm.ports < 64 ? (1ull << pm.ports) - 1 : ~0ull;
    f->map = pm.group_map[f->dest & (GROUPS - 1)] & mask;
  } else {
    f->map = 1ull << f->dest;
  }
  f->pending = f->map;
  pm.count[PKT_ACCEPTED]++;
  for (int p = 0; p < pm.ports; p++)
    if ((f->map >> p) & 1) {
      fifo_push(&pm.flow[f->src][p][f->cls], id);
      pm.count[PKT_COPIES_EXPECTED]++;
    }
}

/* Returns the frame id when the beat taken was the last one and the frame was accepted,
 * -1 inside a frame, and -2 - reason for a frame dropped at ingress. */
int pkt_source_taken(int port, long long cycle) {
  int id = pm.sending[port];
  frame_t *f;
  int verdict;

  if (id == NO_ID) {
    error("beat taken with nothing on the wire", port, 0, 0);
    return -1;
  }
  f = frame(id);
  pm.sent_bytes[port] += BEAT_BYTES;
  if (pm.sent_bytes[port] < f->length) return -1;

  pm.sending[port] = NO_ID;
  pm.count[PKT_FRAMES]++;
  verdict = ingress_verdict(f);
  if (verdict >= 0) {
    pm.drops[verdict]++;
    frame_release(id);
    return -2 - verdict;
  }
  accept_frame(id, cycle);
  return id;
}

/* EGRESS */

static void write_off(int id, int port) {
  frame_t *f = frame(id);
  f->pending &= ~(1ull << port);
  if (!f->pending) frame_release(id);
}

static int same_bytes(const frame_t *f, const sink_t *s) {
  return f->length == s->bytes && memcmp(f->bytes, s->data, (size_t)s->bytes) == 0;
}

static void deliver(int port, int src, int cls) {
  sink_t *s = &pm.sink[port];
  fifo_t *flow = NULL;
  int found = -1;

  /* Without a source from tuser, every flow into the port is searched */
  for (int q = src < 0 ? 0 : src; q < (src < 0 ? pm.ports : src + 1) && found < 0; q++)
    for (int c = cls < 0 ? 0 : cls; c < (cls < 0 ? CLASSES : cls + 1) && found < 0; c++) {
      fifo_t *candidate = &pm.flow[q][port][c];
      for (int i = 0; i < fifo_count(candidate); i++)
        if (same_bytes(frame(fifo_at(candidate, i)), s)) {
          found = i;
          flow = candidate;
          break;
        }
    }

  if (found < 0) {
    error("packet out with no accepted packet of its bytes (port, source, bytes)", port, src, s->bytes);
    return;
  }

  /* Packets of the flow ahead of it are lost, and must show in a drop counter */
  for (int i = 0; i < found; i++) {
    write_off(fifo_pop(flow), port);
    pm.count[PKT_COPIES_LOST]++;
  }

  {
    int id = fifo_pop(flow);
    frame_t *f = frame(id);
    double latency = (double)(s->first_cycle - f->accept_cycle);
    pm.count[PKT_COPIES_DELIVERED]++;
    pm.count[PKT_BYTES_DELIVERED] += s->bytes;
    if (f->measured) pm.count[PKT_WINDOW_DELIVERED] += s->bytes;
    pm.per_port_out[port]++;
    pm.latency_sum += latency;
    if (latency > pm.latency_max) pm.latency_max = latency;
    pm.latency_packets++;
    write_off(id, port);
  }
}

void pkt_sink_beat(int port, const svBitVecVal *data, int keep, svBit last, int src, int cls,
                   long long cycle) {
  sink_t *s = &pm.sink[port];
  int lanes = 0;

  if (s->bytes == 0) s->first_cycle = cycle;
  while (lanes < BEAT_BYTES && ((keep >> lanes) & 1)) lanes++;
  if (keep != (int)((1u << lanes) - 1u) || (!last && lanes != BEAT_BYTES) || lanes == 0)
    error("tkeep not contiguous or partial before tlast (port, keep, last)", port, keep, last);
  if (s->bytes + lanes > MAX_BYTES) {
    error("packet out longer than the maximum (port, bytes)", port, s->bytes + lanes, 0);
    s->bytes = 0;
    return;
  }
  for (int i = 0; i < lanes; i++) s->data[s->bytes + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  s->bytes += lanes;
  if (!last) return;

  if (s->bytes < MIN_BYTES) error("packet out shorter than the minimum (port, bytes)", port, s->bytes, 0);
  deliver(port, src, cls);
  s->bytes = 0;
}

/* Every copy still expected is lost. Returns their number. */
int pkt_close_flows(void) {
  int lost = 0;
  for (int q = 0; q < pm.ports; q++)
    for (int p = 0; p < pm.ports; p++)
      for (int c = 0; c < CLASSES; c++)
        while (fifo_count(&pm.flow[q][p][c])) {
          write_off(fifo_pop(&pm.flow[q][p][c]), p);
          lost++;
        }
  pm.count[PKT_COPIES_LOST] += lost;
  return lost;
}

/* A fabric reset loses whatever it holds and restarts the packet numbers. The line
 * queues keep their packets, but a frame cut by the reset is gone. */
void pkt_restart(void) {
  for (int q = 0; q < pm.ports; q++) {
    for (int p = 0; p < pm.ports; p++)
      for (int c = 0; c < CLASSES; c++) {
        while (fifo_count(&pm.flow[q][p][c])) write_off(fifo_pop(&pm.flow[q][p][c]), p);
        fifo_clear(&pm.flow[q][p][c]);
      }
    if (pm.sending[q] != NO_ID) frame_release(pm.sending[q]);
    pm.sending[q] = NO_ID;
    pm.sink[q].bytes = 0;
  }
  memset(pm.number, 0, sizeof pm.number);
}

/* RESULTS */

int pkt_errors(void) { return (int)pm.errors; }

void pkt_set_quiet(int quiet) { pm.quiet = quiet; }

long long pkt_count(int which) { return which >= 0 && which < PKT_COUNTS ? pm.count[which] : 0; }

long long pkt_drops_expected(int reason) { return reason >= 0 && reason < PKT_DROPS ? pm.drops[reason] : 0; }

int pkt_port_out(int port) { return (int)pm.per_port_out[port]; }

double pkt_latency_mean(void) { return pm.latency_packets ? pm.latency_sum / pm.latency_packets : 0.0; }

double pkt_latency_max(void) { return pm.latency_max; }

/* SEGMENTATION REFERENCE */

int pkt_cells_of(int length) { return (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES; }

static void cell_header(const frame_t *f, int index, uint8_t *h) {
  int cells = pkt_cells_of(f->length);
  int last = index == cells - 1;
  int last_bytes = f->length - PAYLOAD_BYTES * (cells - 1);
  uint32_t seg = (uint32_t)(f->number & 0xffff) | (uint32_t)(index & 0xff) << 16 | (uint32_t)last << 24 |
                 (uint32_t)(last_bytes & 0x7f) << 25;
  uint8_t check = 0;

  memset(h, 0, HEADER_BYTES);
  h[0] = (uint8_t)(1 | f->mcast << 4 | (f->tc & 7) << 5);
  h[1] = (uint8_t)f->dest;
  h[2] = (uint8_t)((f->dest >> 8) & 3);
  for (int i = 0; i < 4; i++) h[4 + i] = (uint8_t)(seg >> (8 * i));
  for (int i = 0; i < 15; i++) check ^= h[i];
  h[15] = check;
}

static void cell_of(const frame_t *f, int index, uint8_t *cell) {
  int first = index * PAYLOAD_BYTES;
  int count = f->length - first < PAYLOAD_BYTES ? f->length - first : PAYLOAD_BYTES;
  cell_header(f, index, cell);
  memset(cell + HEADER_BYTES, 0, PAYLOAD_BYTES);
  if (count > 0) memcpy(cell + HEADER_BYTES, f->bytes + first, (size_t)count);
}

void pkt_cell_bytes(int id, int index, svBitVecVal *cell) {
  uint8_t bytes[CELL_BYTES];
  cell_of(frame(id), index, bytes);
  for (int w = 0; w < CELL_BYTES / 4; w++)
    cell[w] = (svBitVecVal)bytes[4 * w] | (svBitVecVal)bytes[4 * w + 1] << 8 |
              (svBitVecVal)bytes[4 * w + 2] << 16 | (svBitVecVal)bytes[4 * w + 3] << 24;
}

int pkt_packet_length(int id) { return frame(id)->length; }

int pkt_packet_number(int id) { return frame(id)->number; }

void pkt_set_packet_number(int id, int number) { frame(id)->number = number & 0xffff; }

void pkt_packet_byte_range(int id, int first, int count, svBitVecVal *bytes) {
  const frame_t *f = frame(id);
  for (int w = 0; w < (count + 3) / 4; w++) bytes[w] = 0;
  for (int i = 0; i < count && first + i < f->length; i++)
    bytes[i / 4] |= (svBitVecVal)f->bytes[first + i] << (8 * (i % 4));
}

/* REASSEMBLY REFERENCE */

void pkt_ra_init(int timeout_cycles, int bound_cells) {
  for (unsigned i = ra.out_head; i != ra.out_tail; i++) free(ra.out_data[i & 4095]);
  memset(&ra, 0, sizeof ra);
  ra.timeout = timeout_cycles;
  ra.bound = bound_cells;
}

static void ra_discard(context_t *x, int reason) {
  ra.drops[reason]++;
  ra.open_cells -= x->cells;
  x->state = RA_IDLE;
  x->cells = 0;
  x->bytes = 0;
}

static void ra_break(context_t *x, int reason) {
  if (x->state == RA_OPEN) {
    x->state = RA_BROKEN;
    x->reason = reason;
  }
}

static void ra_emit(context_t *x, int src, int cls) {
  unsigned slot = ra.out_tail++ & 4095;
  ra.out_src[slot] = src;
  ra.out_cls[slot] = cls;
  ra.out_bytes[slot] = x->bytes;
  ra.out_data[slot] = (uint8_t *)malloc((size_t)x->bytes);
  memcpy(ra.out_data[slot], x->data, (size_t)x->bytes);
  ra.open_cells -= x->cells;
  x->state = RA_IDLE;
  x->cells = 0;
  x->bytes = 0;
}

static void ra_open(context_t *x, int number, int64_t cycle) {
  x->state = RA_OPEN;
  x->number = number;
  x->next_index = 0;
  x->cells = 0;
  x->bytes = 0;
  x->first_cycle = cycle;
}

/* One cell at the egress port. Returns 1 when it completed a packet. */
int pkt_ra_cell(int src, int cls, const svBitVecVal *cell, int crc_ok, long long cycle) {
  context_t *x = &ra.context[src & (PORTS - 1)][cls & 1];
  uint8_t bytes[CELL_BYTES];
  uint32_t seg;
  int number, index, last, last_bytes, length;

  for (int i = 0; i < CELL_BYTES; i++) bytes[i] = (uint8_t)(cell[i / 4] >> (8 * (i % 4)));
  seg = (uint32_t)bytes[4] | (uint32_t)bytes[5] << 8 | (uint32_t)bytes[6] << 16 | (uint32_t)bytes[7] << 24;
  number = (int)(seg & 0xffff);
  index = (int)((seg >> 16) & 0xff);
  last = (int)((seg >> 24) & 1);
  last_bytes = (int)((seg >> 25) & 0x7f);

  pkt_ra_tick(cycle);

  /* A failed cell breaks the packet open in its context */
  if (!crc_ok) {
    if (x->state == RA_IDLE) {
      ra_open(x, number, cycle);
      x->state = RA_BROKEN;
      x->reason = PKT_DROP_CRC;
    } else {
      ra_break(x, PKT_DROP_CRC);
    }
    return 0;
  }

  /* A new packet number ends the packet before it, whose tail is missing */
  if (x->state != RA_IDLE && number != x->number) {
    ra_break(x, PKT_DROP_MISSING);
    ra_discard(x, x->reason);
  }

  if (x->state == RA_IDLE) {
    ra_open(x, number, cycle);
    if (index != 0) {
      x->state = RA_BROKEN;
      x->reason = PKT_DROP_MISSING;
    }
  } else if (x->state == RA_OPEN && index != x->next_index) {
    if (index == x->next_index - 1) ra_break(x, PKT_DROP_DUPLICATE);
    else if (index > x->next_index) ra_break(x, PKT_DROP_MISSING);
    else ra_break(x, PKT_DROP_INDEX);
  }

  length = last ? last_bytes : PAYLOAD_BYTES;
  if (x->state == RA_OPEN && (index >= MAX_CELLS || (last && (last_bytes < 1 || last_bytes > PAYLOAD_BYTES))))
    ra_break(x, PKT_DROP_INDEX);
  if (x->state == RA_OPEN && last && x->bytes + length < MIN_BYTES) ra_break(x, PKT_DROP_INDEX);

  if (x->state == RA_OPEN) {
    memcpy(x->data + x->bytes, bytes + HEADER_BYTES, (size_t)length);
    x->bytes += length;
    x->next_index = index + 1;
  }
  x->cells++;
  ra.open_cells++;

  if (last) {
    if (x->state == RA_OPEN) {
      ra_emit(x, src, cls);
      return 1;
    }
    ra_discard(x, x->reason);
  }
  return 0;
}

void pkt_ra_tick(long long cycle) {
  if (ra.timeout <= 0) return;
  for (int q = 0; q < PORTS; q++)
    for (int c = 0; c < CLASSES; c++) {
      context_t *x = &ra.context[q][c];
      if (x->state != RA_IDLE && cycle - x->first_cycle > ra.timeout) ra_discard(x, PKT_DROP_TIMEOUT);
    }
}

int pkt_ra_expected_count(void) { return (int)(ra.out_tail - ra.out_head); }

/* Packets leave the port in the order they completed, each compared byte by byte */
void pkt_ra_sink_beat(const svBitVecVal *data, int keep, svBit last, int src, int cls) {
  unsigned slot = ra.out_head & 4095;
  int lanes = 0;

  while (lanes < BEAT_BYTES && ((keep >> lanes) & 1)) lanes++;
  if (keep != (int)((1u << lanes) - 1u) || (!last && lanes != BEAT_BYTES) || lanes == 0)
    error("reassembly tkeep not contiguous or partial before tlast (keep, last)", keep, last, 0);
  if (ra.out_head == ra.out_tail) {
    error("reassembly beat with no packet expected (source, class)", src, cls, 0);
    return;
  }
  if (ra.out_beat == 0 && (src != ra.out_src[slot] || cls != ra.out_cls[slot]))
    error("reassembly packet from the wrong context (source, class, expected source)", src, cls,
          ra.out_src[slot]);
  for (int i = 0; i < lanes; i++) {
    int offset = ra.out_beat * BEAT_BYTES + i;
    uint8_t seen = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
    if (offset >= ra.out_bytes[slot] || seen != ra.out_data[slot][offset]) {
      error("reassembly byte differs (offset, seen, expected length)", offset, seen, ra.out_bytes[slot]);
      break;
    }
  }
  ra.out_beat++;
  if (last) {
    if (ra.out_beat * BEAT_BYTES - BEAT_BYTES + lanes != ra.out_bytes[slot])
      error("reassembly packet length (seen, expected, source)", ra.out_beat * BEAT_BYTES - BEAT_BYTES + lanes,
            ra.out_bytes[slot], src);
    free(ra.out_data[slot]);
    ra.out_head++;
    ra.out_beat = 0;
  }
}

long long pkt_ra_drops(int reason) { return reason >= 0 && reason < PKT_DROPS ? ra.drops[reason] : 0; }

int pkt_ra_open_cells(void) { return ra.open_cells; }

/* CRC */

int pkt_crc32(const svBitVecVal *bytes, int count) {
  uint8_t buffer[CELL_BYTES + 16];
  if (count > (int)sizeof buffer) count = (int)sizeof buffer;
  for (int i = 0; i < count; i++) buffer[i] = (uint8_t)(bytes[i / 4] >> (8 * (i % 4)));
  return (int)crc32(crc32(0L, Z_NULL, 0), buffer, (uInt)count);
}

int pkt_crc32_check_value(void) {
  static const unsigned char text[] = "123456789";
  return (int)crc32(crc32(0L, Z_NULL, 0), text, 9);
}
