#include "rsf_pkt_model.h"

#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>
#include <zlib.h>

#include "../model/rsf_tb_common.h"
#include "rsf_pkt_common.h"

#define GROUPS 1024
#define TABLE (1u << 18)
#define NO_ID (-1)

/* 50 Gb/s in bytes per cycle at 450 MHz */
#define LINE_BYTES_PER_CYCLE 13.89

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
  int keep_beat;               /* beat with a broken tkeep, from 1, or 0 */
  int length;
  int capacity;
  uint8_t *bytes;
  int verdict;                 /* drop reason at ingress, or -1 */
  int seg_cells;               /* cells the segmenter sends, an abort cell included */
  int found_beat;              /* beat of the drop, from 1 */
  int number;                  /* packet number, when a cell was sent */
  int cut;                     /* cut by an IM restart, counted at the segmenter */
  uint64_t map;                /* ports expected to deliver */
  uint64_t pending;            /* ports not yet delivered or written off */
  uint64_t delivered;          /* ports that delivered it whole */
  int either;                  /* the class and map below are allowed too */
  int other_cls;
  uint64_t other_map;
  int64_t accept_cycle;
} frame_t;

typedef struct {
  int burst_left;
  int64_t next_cycle;          /* bursty: next packet of the burst, or end of the idle gap */
  int dest;
} source_t;

typedef struct {
  int bytes;
  uint8_t data[LIMIT_BYTES + 2 * BEAT_BYTES];
  int64_t first_cycle;
} sink_t;

static struct {
  uint64_t rng;
  int ports;
  int modules;
  int ports_per_module;
  int max_bytes;
  int keep_frames;             /* a bench releases frames itself */

  int pattern;
  int bursty;
  double load;
  int tc_mask;
  int size_min, size_max;
  int class_of_tc[8];

  double mc_fraction;
  int mc_group_first, mc_group_count;
  uint64_t group_map[GROUPS];

  int next_id;
  frame_t *frames;
  rsf_fifo_t line[PORTS];
  int sending[PORTS];          /* frame on the wire at each source, or NO_ID */
  int sent_bytes[PORTS];
  source_t source[PORTS];
  int number[PORTS];           /* packet number per source port, shared by both classes */
  rsf_fifo_t flow[PORTS][PORTS][CLASSES];
  sink_t sink[PORTS];

  long errors;
  int quiet;
  long long count[PKT_COUNTS];
  long long drops[PKT_DROPS];
  long long port_count[PORTS][PKT_PORT_COUNTS];
  long long per_port_out[PORTS];
  long long per_port_lost[PORTS];
  long long per_port_aborted[PORTS];
  long long per_source_lost[PORTS];
  double latency_sum, latency_max;
  long long latency_packets;
} pm;

void pkt_error(const char *what, int a, int b, int c) {
  pm.errors++;
  if (!pm.quiet && pm.errors <= MAX_ERRORS_SHOWN) printf("ERROR model: %s (%d %d %d)\n", what, a, b, c);
}

/* RANDOM NUMBERS */

/* A draw among one value takes no random number */
static int below(int n) { return n <= 1 ? 0 : rsf_below(&pm.rng, n); }

int pkt_random(int n) { return below(n); }

/* FRAMES */

static frame_t *frame(int id) { return &pm.frames[(unsigned)id & (TABLE - 1)]; }

void pkt_frame_release(int id) {
  frame_t *f = frame(id);
  free(f->bytes);
  memset(f, 0, sizeof *f);
}

static void frame_append(frame_t *f, int length, int id) {
  if (f->length + length > f->capacity) {
    f->capacity = f->length + length;
    f->bytes = (uint8_t *)realloc(f->bytes, (size_t)f->capacity);
  }

  /* Bytes 0 and 1 of every packet carry its id, which helps to read a failure */
  for (int i = 0; i < length; i++) {
    uint8_t value = (uint8_t)rsf_splitmix(&pm.rng);
    if (i == 0) value = (uint8_t)id;
    if (i == 1) value = (uint8_t)(id >> 8);
    f->bytes[f->length + i] = value;
  }
  f->length += length;
}

static int draw_length(void) { return pm.size_min + below(pm.size_max - pm.size_min + 1); }

static int packet_length(int fault, int length) {
  if (fault == PKT_FAULT_SHORT) return 1 + below(MIN_BYTES - 1);
  if (fault == PKT_FAULT_LONG) return pm.max_bytes + 1 + below(4 * BEAT_BYTES);
  if (length <= 0) length = draw_length();
  if (fault == PKT_FAULT_NO_LAST) length = (length + BEAT_BYTES - 1) / BEAT_BYTES * BEAT_BYTES;
  return length;
}

/* A packet after one sent without tlast joins that frame, which keeps the first header. */
static int queue_packet(int src, int dest, int tc, int mcast, int length, int fault) {
  rsf_fifo_t *line = &pm.line[src];
  int last = rsf_fifo_count(line) ? (int)rsf_fifo_at(line, rsf_fifo_count(line) - 1) : NO_ID;
  int id;
  frame_t *f;

  pm.count[PKT_GENERATED]++;
  if (last != NO_ID && frame(last)->open) {
    f = frame(last);
    f->open = fault == PKT_FAULT_NO_LAST;
    frame_append(f, length, pm.next_id++);
    return last;
  }

  id = pm.next_id++;
  f = frame(id);
  if (f->state != FRAME_FREE) {
    pkt_error("frame table overflow", id, src, 0);
    pkt_frame_release(id);
  }
  f->state = FRAME_QUEUED;
  f->src = src;
  f->tc = tc & 7;
  f->cls = pm.class_of_tc[tc & 7];
  f->mcast = mcast;
  f->dest = dest & 0x3ff;
  f->fault = fault;
  f->open = fault == PKT_FAULT_NO_LAST;
  f->verdict = -1;
  frame_append(f, length, id);
  if (fault == PKT_FAULT_KEEP) f->keep_beat = 1 + below((length + BEAT_BYTES - 1) / BEAT_BYTES);
  rsf_fifo_push(line, id);
  return id;
}

/* SETTINGS */

void pkt_init(int seed, int modules, int ports_per_module, int max_bytes) {
  for (int p = 0; p < PORTS; p++) {
    rsf_fifo_free(&pm.line[p]);
    for (int q = 0; q < PORTS; q++)
      for (int c = 0; c < CLASSES; c++) rsf_fifo_free(&pm.flow[p][q][c]);
  }
  if (pm.frames)
    for (unsigned i = 0; i < TABLE; i++) free(pm.frames[i].bytes);
  free(pm.frames);
  memset(&pm, 0, sizeof pm);
  pm.rng = 0x5eed0000ull + (uint64_t)seed;
  pm.modules = modules;
  pm.ports_per_module = ports_per_module;
  pm.ports = modules * ports_per_module;
  pm.max_bytes = max_bytes > LIMIT_BYTES ? LIMIT_BYTES : max_bytes;
  pm.frames = (frame_t *)calloc(TABLE, sizeof *pm.frames);
  pm.tc_mask = 1;
  pm.size_min = MIN_BYTES;
  pm.size_max = pm.max_bytes;
  for (int p = 0; p < PORTS; p++) pm.sending[p] = NO_ID;
}

void pkt_keep_frames(int keep) { pm.keep_frames = keep; }

void pkt_set_traffic(int pattern, int bursty, double load, int tc_mask, int size_min, int size_max) {
  pm.pattern = pattern;
  pm.bursty = bursty;
  pm.load = load;
  pm.tc_mask = tc_mask ? tc_mask : 1;
  pm.size_min = size_min < MIN_BYTES ? MIN_BYTES : size_min;
  pm.size_max = size_max > pm.max_bytes ? pm.max_bytes : size_max;
  if (pm.size_max < pm.size_min) pm.size_max = pm.size_min;
  memset(pm.source, 0, sizeof pm.source);
}

void pkt_set_class_map(int class_map) {
  rsf_class_map(pm.class_of_tc, class_map);
}

void pkt_mc_set_traffic(double fraction, int group_first, int group_count) {
  pm.mc_fraction = fraction;
  pm.mc_group_first = group_first;
  pm.mc_group_count = group_count;
}

void pkt_mc_set_map(int group, int low, int high) {
  pm.group_map[group & (GROUPS - 1)] = rsf_group_map(low, high);
}

/* A copy at port p that only the second setting of the frame expects */
static int other_only(const frame_t *f, int p) {
  return (f->other_map >> p) & 1 && (f->other_cls != f->cls || !((f->map >> p) & 1));
}

/* A queued frame may also leave in the class that class_map gives its traffic class and, when
 * multicast, on the ports of the map low, high. Its first copy out that only one of the two
 * settings explains decides, and every copy must then follow that setting. */
void pkt_frame_either(int id, int class_map, int low, int high) {
  frame_t *f = frame(id);
  int class_of_tc[8];
  if (f->state != FRAME_QUEUED && f->state != FRAME_SENDING) {
    pkt_error("second setting for a frame past ingress (frame, state)", id, f->state, 0);
    return;
  }
  rsf_class_map(class_of_tc, class_map);
  f->either = 1;
  f->other_cls = class_of_tc[f->tc];
  f->other_map = rsf_group_map(low, high);
}

/* TRAFFIC */

static int draw_dest(int src) { return rsf_draw_dest(&pm.rng, pm.pattern, src, pm.ports); }

static void generate_one(int src, int dest) {
  int tc = rsf_draw_tc(&pm.rng, pm.tc_mask);
  int length = draw_length();
  if (pm.mc_group_count > 0 && rsf_uniform01(&pm.rng) < pm.mc_fraction)
    queue_packet(src, pm.mc_group_first + below(pm.mc_group_count), tc, 1, length, PKT_FAULT_NONE);
  else
    queue_packet(src, dest, tc, 0, length, PKT_FAULT_NONE);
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
      if (rsf_uniform01(&pm.rng) < pm.load / cycles_per_packet) generate_one(p, draw_dest(p));
      continue;
    }

    if (cycle < s->next_cycle) continue;
    if (s->burst_left == 0) {
      s->burst_left = 1 + rsf_geometric(&pm.rng, 15.0);
      s->dest = draw_dest(p);
    }
    generate_one(p, s->dest);
    s->burst_left--;
    s->next_cycle = cycle + (int64_t)(cycles_per_packet + 0.5);
    if (s->burst_left == 0)
      s->next_cycle += rsf_geometric(&pm.rng, 16.0 * cycles_per_packet * (1.0 - pm.load) / pm.load);
  }
}

int pkt_send(int src, int dest, int tc, int length, int fault) {
  length = packet_length(fault, length);
  if (fault == PKT_FAULT_DEST) dest = pm.ports + below(1024 - pm.ports);
  return queue_packet(src, dest, tc, 0, length, fault);
}

/* A packet of exactly length bytes, with tkeep broken on beat keep_beat (from 1) or on none */
int pkt_send_exact(int src, int dest, int tc, int length, int keep_beat) {
  int beats = (length + BEAT_BYTES - 1) / BEAT_BYTES;
  int fault = keep_beat > 0 ? PKT_FAULT_KEEP : length < MIN_BYTES ? PKT_FAULT_SHORT : PKT_FAULT_NONE;
  int id;
  if (length < 1 || keep_beat < 0 || keep_beat > beats) {
    pkt_error("exact packet outside its limits", length, keep_beat, beats);
    return NO_ID;
  }
  id = queue_packet(src, dest, tc, 0, length, PKT_FAULT_NONE);
  frame(id)->fault = fault;
  frame(id)->keep_beat = keep_beat;
  return id;
}

int pkt_send_mcast(int src, int group, int tc, int length) {
  return queue_packet(src, group & (GROUPS - 1), tc, 1, packet_length(PKT_FAULT_NONE, length), PKT_FAULT_NONE);
}

/* INGRESS */

int pkt_line_backlog(int port) { return rsf_fifo_count(&pm.line[port]) + (pm.sending[port] != NO_ID); }

static int beats_of(int length) { return (length + BEAT_BYTES - 1) / BEAT_BYTES; }

/* The first reason found, by beat and then in the order header, framing, short, long. The
 * segmenter has sent every cell completed before that beat, and an abort cell follows them. */
static void ingress_verdict(frame_t *f) {
  int beats = beats_of(f->length);
  int limit_beats = pm.max_bytes / BEAT_BYTES;
  int found = 1 << 30;
  int sent;

  f->verdict = -1;
  if (!f->mcast && f->dest >= pm.ports) {
    f->verdict = PKT_DROP_HEADER;
    found = 1;
  }
  if (f->keep_beat > 0 && f->keep_beat < found) {
    f->verdict = PKT_DROP_FRAMING;
    found = f->keep_beat;
  }
  if (f->length < MIN_BYTES && beats < found) {
    f->verdict = PKT_DROP_SHORT;
    found = beats;
  }
  if (beats > limit_beats && limit_beats + 1 < found) {
    f->verdict = PKT_DROP_LONG;
    found = limit_beats + 1;
  }

  f->found_beat = found;
  if (f->verdict < 0) {
    f->seg_cells = (f->length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
    return;
  }
  sent = (f->verdict == PKT_DROP_FRAMING || f->verdict == PKT_DROP_LONG) ? (found - 1) / CELL_BEATS : 0;
  f->seg_cells = sent ? sent + 1 : 0;
}

/* The current beat of the frame on the wire at a port. A frame that is still open waits
 * for the packet that closes it. */
int pkt_source_beat(int port, svBitVecVal *data, int *keep, svBit *last, int *dest, int *tc,
                    svBit *mcast) {
  frame_t *f;
  int offset;
  int lanes;

  if (pm.sending[port] == NO_ID) {
    if (!rsf_fifo_count(&pm.line[port]) || frame((int)rsf_fifo_at(&pm.line[port], 0))->open) return 0;
    pm.sending[port] = (int)rsf_fifo_pop(&pm.line[port]);
    pm.sent_bytes[port] = 0;
    f = frame(pm.sending[port]);
    f->state = FRAME_SENDING;
    ingress_verdict(f);
    if (f->seg_cells > 0) {
      f->number = pm.number[f->src];
      pm.number[f->src] = (f->number + 1) & 0xffff;
    }
  }

  f = frame(pm.sending[port]);
  offset = pm.sent_bytes[port];
  lanes = f->length - offset < BEAT_BYTES ? f->length - offset : BEAT_BYTES;
  for (int w = 0; w < BEAT_BYTES / 4; w++) data[w] = 0;
  for (int i = 0; i < lanes; i++) data[i / 4] |= (svBitVecVal)f->bytes[offset + i] << (8 * (i % 4));
  *keep = (int)((1u << lanes) - 1u);
  *last = offset + lanes == f->length;

  /* A hole on the last beat, or one byte short on any other */
  if (f->keep_beat == offset / BEAT_BYTES + 1) *keep = *last ? (*keep & ~1) | (lanes == 1 ? 2 : 0) : 0x7fff;

  *dest = f->dest;
  *tc = f->tc;
  *mcast = (svBit)f->mcast;
  return 1;
}

int pkt_source_frame(int port) { return pm.sending[port]; }

/* Every frame queued at a port through ingress at once. Returns the verdict of the last. */
int pkt_ingest(int port) {
  svBitVecVal data[4];
  int keep, dest, tc, verdict = -1;
  svBit last, mcast;
  while (pkt_source_beat(port, data, &keep, &last, &dest, &tc, &mcast)) verdict = pkt_source_taken(port, 0);
  return verdict;
}

static void accept_frame(int id, int64_t cycle) {
  frame_t *f = frame(id);
  uint64_t mask = pm.ports < 64 ? (1ull << pm.ports) - 1 : ~0ull;
  f->state = FRAME_ACCEPTED;
  f->accept_cycle = cycle;
  f->map = f->mcast ? pm.group_map[f->dest & (GROUPS - 1)] & mask : 1ull << f->dest;
  f->pending = f->map;
  pm.count[PKT_ACCEPTED]++;
  for (int p = 0; p < pm.ports; p++)
    if ((f->map >> p) & 1) {
      rsf_fifo_push(&pm.flow[f->src][p][f->cls], id);
      pm.count[PKT_COPIES_EXPECTED]++;
    }

  /* Copies of the other setting that the first one does not expect */
  if (f->either) {
    f->other_map = f->mcast ? f->other_map & mask : f->map;
    f->pending |= f->other_map;
    for (int p = 0; p < pm.ports; p++)
      if (other_only(f, p)) {
        rsf_fifo_push(&pm.flow[f->src][p][f->other_cls], id);
        pm.count[PKT_COPIES_EXPECTED]++;
      }
  }
  if (!f->pending && !pm.keep_frames) pkt_frame_release(id);
}

/* Returns the frame id when the beat taken was the last one and the frame was accepted,
 * -1 inside a frame, and -2 - reason for a frame dropped at ingress. */
int pkt_source_taken(int port, long long cycle) {
  int id = pm.sending[port];
  frame_t *f;

  if (id == NO_ID) {
    pkt_error("beat taken with nothing on the wire", port, 0, 0);
    return -1;
  }
  f = frame(id);
  pm.sent_bytes[port] += BEAT_BYTES;
  if (pm.sent_bytes[port] < f->length) return -1;

  pm.sending[port] = NO_ID;
  pm.count[PKT_FRAMES]++;
  if (f->cut) {
    pm.port_count[port][PKT_PORT_RESTART_DISCARDS]++;
    f->state = FRAME_DROPPED;
    if (!pm.keep_frames) pkt_frame_release(id);
    return -2 - PKT_DROPS;
  }
  if (f->seg_cells > 0 && f->verdict >= 0) pm.port_count[port][PKT_PORT_ABORT_CELLS]++;
  if (f->verdict >= 0) {
    int verdict = f->verdict;
    pm.drops[verdict]++;
    pm.port_count[port][PKT_PORT_HEADER_DROPS + verdict]++;
    f->state = FRAME_DROPPED;
    if (!pm.keep_frames) pkt_frame_release(id);
    return -2 - verdict;
  }
  pm.port_count[port][PKT_PORT_PACKETS]++;
  accept_frame(id, cycle);
  return id;
}

/* An IM restart cuts the packet on the wire at a port once a beat of it was taken. Its cells
 * are lost with the IM's rows, the rest of its beats are taken and discarded, and the
 * segmenter counts it once. Returns 1 when a packet was cut. */
int pkt_cut_port(int port) {
  int id = pm.sending[port];
  if (id == NO_ID || pm.sent_bytes[port] == 0) return 0;
  frame(id)->cut = 1;
  return 1;
}

/* EGRESS */

static void count_lost(int id, int port) {
  pm.per_port_lost[port]++;
  pm.per_source_lost[frame(id)->src]++;
}

static void write_off(int id, int port) {
  frame_t *f = frame(id);
  f->pending &= ~(1ull << port);
  if (!f->pending && !pm.keep_frames) pkt_frame_release(id);
}

static void flow_remove(rsf_fifo_t *flow, int id) {
  int count = rsf_fifo_count(flow);
  for (int i = 0; i < count; i++) {
    int next = (int)rsf_fifo_pop(flow);
    if (next != id) rsf_fifo_push(flow, (uint32_t)next);
  }
}

/* A copy out in class cls at port fixes the setting of a frame allowed two, unless both
 * settings expect that copy. The copies that only the setting not taken expects are removed. */
static void settle(int id, int port, int cls) {
  frame_t *f = frame(id);
  int own = cls == f->cls && (f->map >> port) & 1;
  int other = cls == f->other_cls && (f->other_map >> port) & 1;
  if (own && other) return;

  if (other) {
    int kept_cls = f->cls;
    uint64_t kept_map = f->map;
    f->cls = f->other_cls;
    f->map = f->other_map;
    f->other_cls = kept_cls;
    f->other_map = kept_map;
  }
  for (int p = 0; p < pm.ports; p++)
    if (other_only(f, p)) {
      flow_remove(&pm.flow[f->src][p][f->other_cls], id);
      pm.count[PKT_COPIES_EXPECTED]--;
    }
  f->pending &= f->map;
  f->either = 0;
}

static int same_bytes(const frame_t *f, const sink_t *s) {
  return f->length == s->bytes && memcmp(f->bytes, s->data, (size_t)s->bytes) == 0;
}

static void deliver(int port, int src, int cls, int mcast) {
  sink_t *s = &pm.sink[port];
  rsf_fifo_t *flow = &pm.flow[src][port][cls];
  int found = -1;

  for (int i = 0; i < rsf_fifo_count(flow); i++)
    if (same_bytes(frame((int)rsf_fifo_at(flow, i)), s)) {
      found = i;
      break;
    }
  if (found < 0) {
    pkt_error("packet out that its flow does not hold (port, source, bytes)", port, src, s->bytes);
    return;
  }

  /* Packets of the flow ahead of it are lost, and must show in a drop counter */
  for (int i = 0; i < found; i++) {
    int id = (int)rsf_fifo_pop(flow);
    count_lost(id, port);
    write_off(id, port);
    pm.count[PKT_COPIES_LOST]++;
  }

  {
    int id = (int)rsf_fifo_pop(flow);
    frame_t *f = frame(id);
    double latency = (double)(s->first_cycle - f->accept_cycle);
    if (f->mcast != mcast) pkt_error("packet out with the wrong mcast bit (port, source, mcast)", port, src, mcast);
    pm.count[PKT_COPIES_DELIVERED]++;
    pm.count[PKT_BYTES_DELIVERED] += s->bytes;
    pm.per_port_out[port]++;
    pm.latency_sum += latency;
    if (latency > pm.latency_max) pm.latency_max = latency;
    pm.latency_packets++;
    f->delivered |= 1ull << port;
    if (f->either) settle(id, port, cls);
    write_off(id, port);
  }
}

/* A packet ended with the error bit carries its first whole cells, so it must be the start of a
 * copy its flow still expects. The copy stays expected and is written off later. */
static void check_aborted(int port, int src, int cls) {
  const sink_t *s = &pm.sink[port];
  const rsf_fifo_t *flow = &pm.flow[src][port][cls];
  if (s->bytes % PAYLOAD_BYTES != 0) pkt_error("packet ended with the error bit inside a cell (port, source, bytes)", port, src, s->bytes);
  for (int i = 0; i < rsf_fifo_count(flow); i++) {
    const frame_t *f = frame((int)rsf_fifo_at(flow, i));
    if (f->length > s->bytes && memcmp(f->bytes, s->data, (size_t)s->bytes) == 0) return;
  }
  pkt_error("packet ended with the error bit is the start of no expected copy (port, source, bytes)", port, src, s->bytes);
}

/* tuser is {error, mcast, class, source port}. A packet ending with the error bit is one the
 * line card drops, so its copy stays expected and is written off as lost. */
void pkt_sink_beat(int port, const svBitVecVal *data, int keep, svBit last, int user, long long cycle) {
  sink_t *s = &pm.sink[port];
  int lanes = 0;

  if (s->bytes == 0) s->first_cycle = cycle;
  while (lanes < BEAT_BYTES && ((keep >> lanes) & 1)) lanes++;
  if (keep != (int)((1u << lanes) - 1u) || (!last && lanes != BEAT_BYTES) || lanes == 0)
    pkt_error("tkeep not a run from byte 0, or partial before tlast (port, keep, last)", port, keep, last);
  if ((user >> 8) & 1 && !last) pkt_error("error bit before tlast (port, user)", port, user, 0);
  if (s->bytes + lanes > pm.max_bytes) {
    pkt_error("packet out longer than the largest (port, bytes)", port, s->bytes + lanes, 0);
    s->bytes = 0;
    return;
  }
  for (int i = 0; i < lanes; i++) s->data[s->bytes + i] = (uint8_t)(data[i / 4] >> (8 * (i % 4)));
  s->bytes += lanes;
  if (!last) return;

  if ((user >> 8) & 1) {
    pm.count[PKT_COPIES_ABORTED]++;
    pm.per_port_aborted[port]++;
    check_aborted(port, user & 63, (user >> 6) & 1);
  } else {
    if (s->bytes < MIN_BYTES) pkt_error("packet out shorter than 64 bytes (port, bytes)", port, s->bytes, 0);
    deliver(port, user & 63, (user >> 6) & 1, (user >> 7) & 1);
  }
  s->bytes = 0;
}

/* Copies of accepted packets neither delivered nor written off */
int pkt_copies_pending(void) {
  int pending = 0;
  for (int q = 0; q < pm.ports; q++)
    for (int p = 0; p < pm.ports; p++)
      for (int c = 0; c < CLASSES; c++) pending += rsf_fifo_count(&pm.flow[q][p][c]);
  return pending;
}

/* Every copy still expected is lost. Returns their number. */
int pkt_close_flows(void) {
  int lost = 0;
  for (int q = 0; q < pm.ports; q++)
    for (int p = 0; p < pm.ports; p++)
      for (int c = 0; c < CLASSES; c++)
        while (rsf_fifo_count(&pm.flow[q][p][c])) {
          int id = (int)rsf_fifo_pop(&pm.flow[q][p][c]);
          count_lost(id, p);
          write_off(id, p);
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
      for (int c = 0; c < CLASSES; c++)
        while (rsf_fifo_count(&pm.flow[q][p][c])) write_off((int)rsf_fifo_pop(&pm.flow[q][p][c]), p);
    if (pm.sending[q] != NO_ID) pkt_frame_release(pm.sending[q]);
    pm.sending[q] = NO_ID;
    pm.sink[q].bytes = 0;
  }
  memset(pm.number, 0, sizeof pm.number);
  memset(pm.port_count, 0, sizeof pm.port_count);
  memset(pm.per_port_out, 0, sizeof pm.per_port_out);
  memset(pm.per_port_lost, 0, sizeof pm.per_port_lost);
  memset(pm.per_port_aborted, 0, sizeof pm.per_port_aborted);
  memset(pm.per_source_lost, 0, sizeof pm.per_source_lost);
  pm.count[PKT_COPIES_LOST] = 0;
  pm.count[PKT_COPIES_ABORTED] = 0;
}

/* RESULTS */

int pkt_errors(void) { return (int)pm.errors; }

void pkt_set_quiet(int quiet) { pm.quiet = quiet; }

long long pkt_count(int which) { return which >= 0 && which < PKT_COUNTS ? pm.count[which] : 0; }

long long pkt_drops_expected(int reason) { return reason >= 0 && reason < PKT_DROPS ? pm.drops[reason] : 0; }

long long pkt_port_count(int port, int which) {
  return which >= 0 && which < PKT_PORT_COUNTS ? pm.port_count[port & (PORTS - 1)][which] : 0;
}

int pkt_port_out(int port) { return (int)pm.per_port_out[port]; }

int pkt_port_lost(int port) { return (int)pm.per_port_lost[port]; }

int pkt_port_aborted(int port) { return (int)pm.per_port_aborted[port]; }

int pkt_source_lost(int port) { return (int)pm.per_source_lost[port]; }

double pkt_latency_mean(void) { return pm.latency_packets ? pm.latency_sum / pm.latency_packets : 0.0; }

double pkt_latency_max(void) { return pm.latency_max; }

/* SEGMENTATION REFERENCE */

int pkt_cells_of(int length) { return (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES; }

int pkt_seg_cells(int id) { return frame(id)->seg_cells; }

/* Cells of a frame that are complete once its beat b (from 1) is in */
int pkt_seg_cells_by_beat(int id, int beat) {
  const frame_t *f = frame(id);
  int beats = beats_of(f->length);
  if (f->seg_cells == 0) return 0;
  if (f->verdict >= 0) return beat >= f->found_beat ? f->seg_cells : beat / CELL_BEATS;
  return beat >= beats ? f->seg_cells : beat / CELL_BEATS;
}

int pkt_packet_length(int id) { return frame(id)->length; }

int pkt_packet_number(int id) { return frame(id)->number; }

int pkt_packet_class(int id) { return frame(id)->cls; }

/* Outcome of a kept frame at one port: 1 delivered, 0 written off, -1 still expected */
int pkt_frame_outcome(int id, int port) {
  const frame_t *f = frame(id);
  if ((f->delivered >> port) & 1) return 1;
  return ((f->pending >> port) & 1) ? -1 : 0;
}

/* Frame state: 0 waiting or on the wire, 1 accepted, 2 dropped at ingress */
int pkt_frame_state(int id) {
  int state = frame(id)->state;
  return state == FRAME_ACCEPTED ? 1 : state == FRAME_DROPPED ? 2 : 0;
}

/* One line about a frame, for failure reports */
void pkt_frame_show(int id) {
  const frame_t *f = frame(id);
  printf("  frame %d: source %d, dest %d, tc %d, mcast %d, %d bytes, fault %d, tkeep broken on beat %d, "
         "verdict %d, %d cells sent, number %d\n",
         id, f->src, f->dest, f->tc, f->mcast, f->length, f->fault, f->keep_beat, f->verdict, f->seg_cells, f->number);
}

void pkt_packet_byte_range(int id, int first, int count, svBitVecVal *bytes) {
  const frame_t *f = frame(id);
  for (int w = 0; w < (count + 3) / 4; w++) bytes[w] = 0;
  for (int i = 0; i < count && first + i < f->length; i++)
    bytes[i / 4] |= (svBitVecVal)f->bytes[first + i] << (8 * (i % 4));
}

/* Cell index of the segmenter's output for one frame, the abort cell included */
void pkt_seg_cell(int id, int index, svBitVecVal *cell) {
  const frame_t *f = frame(id);
  uint8_t bytes[CELL_BYTES];
  int aborted = f->verdict >= 0 && index == f->seg_cells - 1;
  int cells = pkt_cells_of(f->length);
  int last = aborted || (f->verdict < 0 && index == cells - 1);
  int last_bytes = (last && !aborted) ? f->length - PAYLOAD_BYTES * (cells - 1) : 0;
  int first = index * PAYLOAD_BYTES;
  uint8_t check = 0;

  memset(bytes, 0, sizeof bytes);
  bytes[0] = (uint8_t)(1 | f->mcast << 4 | f->tc << 5);
  bytes[1] = (uint8_t)f->dest;
  bytes[2] = (uint8_t)(f->dest >> 8);
  bytes[4] = (uint8_t)f->number;
  bytes[5] = (uint8_t)(f->number >> 8);
  bytes[6] = (uint8_t)index;
  bytes[7] = (uint8_t)(last | last_bytes << 1);
  bytes[8] = (uint8_t)aborted;
  for (int i = 0; i < 15; i++) check ^= bytes[i];
  bytes[15] = check;
  if (!aborted)
    for (int i = 0; i < PAYLOAD_BYTES && first + i < f->length; i++) bytes[HEADER_BYTES + i] = f->bytes[first + i];

  for (int w = 0; w < CELL_BYTES / 4; w++)
    cell[w] = (svBitVecVal)bytes[4 * w] | (svBitVecVal)bytes[4 * w + 1] << 8 |
              (svBitVecVal)bytes[4 * w + 2] << 16 | (svBitVecVal)bytes[4 * w + 3] << 24;
}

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
