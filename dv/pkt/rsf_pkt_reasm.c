#include <stdint.h>
#include <stdio.h>
#include <stddef.h>
#include <string.h>

#include "rsf_pkt_common.h"
#include "rsf_pkt_model.h"

#define ROWS 2048
#define SEND_QUEUE 4096
#define PRIORITY_SLACK_SLOTS 16
#define POOL 1024

enum { ROW_FREE, ROW_HELD, ROW_TO_READ, ROW_TO_RELEASE };
enum { CTX_IDLE, CTX_OPEN, CTX_DROPPING };

typedef struct {
  int state;
  int number;
  int next;
  int cells;
  int addr[LIMIT_CELLS];
  int64_t last_slot;
  int seen;                    /* a cell has reached the context since reset */
} context_t;

typedef struct {
  int src, cls, mcast;
  int cells;
  int addr[LIMIT_CELLS];
  int bytes;
  int first_bad;               /* first cell that fails at its read, or -1 */
  int64_t done_slot;
  uint8_t data[LIMIT_CELLS * PAYLOAD_BYTES];  /* the rows can be reused before the line */
} packet_t;

typedef struct {
  packet_t *items[SEND_QUEUE];
  unsigned head, tail;
} packet_queue_t;

static struct {
  int port;
  int max_cells;
  int rows;
  int timeout;                 /* units of 16 slots, 0 off */
  int partial_max;
  int partial;
  int64_t now;                 /* slot of the last sweep */
  int stamp_valid[PORTS][CLASSES];
  int stamp_expected[PORTS][CLASSES];
  int stamp_epoch[PORTS][CLASSES];
  context_t context[PORTS][CLASSES];
  uint8_t row[ROWS][CELL_BYTES];
  uint8_t row_state[ROWS];
  uint8_t row_bad[ROWS];
  packet_queue_t read_list[CLASSES];
  packet_queue_t line_list[CLASSES];
  packet_t *reading;
  int read_cells;
  packet_t *on_line;
  int line_bytes;
  int stall_tolerant;          /* a stall may drop packets or end them early */
  packet_t pool[POOL];         /* packets are taken in turn and never outlive the pool */
  unsigned pool_next;
  long long counter[PKT_RA_COUNTS];
} ra;

static void queue_push(packet_queue_t *q, packet_t *p) {
  if (q->tail - q->head == SEND_QUEUE) {
    pkt_error("reassembly reference send queue full", (int)q->tail, 0, 0);
    return;
  }
  q->items[q->tail++ % SEND_QUEUE] = p;
}

static packet_t *queue_head(const packet_queue_t *q) {
  return q->head == q->tail ? NULL : q->items[q->head % SEND_QUEUE];
}

static void queue_pop(packet_queue_t *q) { q->head++; }

void pkt_ra_init(int port, int modules, int max_cells, int rows) {
  memset(&ra, 0, sizeof ra);
  ra.port = port;
  ra.max_cells = max_cells > LIMIT_CELLS ? LIMIT_CELLS : max_cells;
  ra.rows = rows > ROWS ? ROWS : rows;
  ra.timeout = 1024;
  ra.partial_max = 2 * modules * ra.max_cells;
}

void pkt_ra_settings(int timeout_units, int partial_max) {
  ra.timeout = timeout_units;
  ra.partial_max = partial_max;
}

int pkt_ra_row_due(int addr) { return ra.row_state[addr % ROWS] == ROW_TO_RELEASE; }

int pkt_ra_partial(void) { return ra.partial; }

long long pkt_ra_counter(int which) { return which >= 0 && which < PKT_RA_COUNTS ? ra.counter[which] : 0; }

/* CONTEXT TABLE */

static void release_cell(int addr) { ra.row_state[addr] = ROW_TO_RELEASE; }

static void release_open(context_t *x) {
  if (x->state != CTX_OPEN) return;
  for (int i = 0; i < x->cells; i++) release_cell(x->addr[i]);
  ra.partial -= x->cells;
  x->cells = 0;
  x->state = CTX_IDLE;
}

static void drop_context(context_t *x, int number, int last) {
  x->state = last ? CTX_IDLE : CTX_DROPPING;
  x->number = number;
  x->cells = 0;
}

static void complete(context_t *x, int src, int cls, int mcast, int last_bytes, int64_t slot) {
  packet_t *p = &ra.pool[ra.pool_next++ % POOL];
  memset(p, 0, offsetof(packet_t, data));
  p->src = src;
  p->cls = cls;
  p->mcast = mcast;
  p->cells = x->cells;
  p->bytes = PAYLOAD_BYTES * (x->cells - 1) + last_bytes;
  p->first_bad = -1;
  p->done_slot = slot;
  for (int i = 0; i < x->cells; i++) {
    p->addr[i] = x->addr[i];
    memcpy(p->data + PAYLOAD_BYTES * i, ra.row[x->addr[i]] + HEADER_BYTES, PAYLOAD_BYTES);
    ra.row_state[x->addr[i]] = ROW_TO_READ;
    if (ra.row_bad[x->addr[i]] && p->first_bad < 0) p->first_bad = i;
  }
  ra.partial -= x->cells;
  x->cells = 0;
  x->state = CTX_IDLE;

  /* Every cell is read in any case. A failure on the first keeps the packet off the line,
   * and one on a later cell ends it there with the error bit. */
  queue_push(&ra.read_list[cls], p);
  if (p->first_bad == 0) {
    ra.counter[PKT_RA_ERROR]++;
    return;
  }
  if (p->first_bad > 0) ra.counter[PKT_RA_ABORTED]++;
  queue_push(&ra.line_list[cls], p);
}

/* Whether the timeout has surely acted on a context, may have, or surely has not */
enum { TIMEOUT_NO, TIMEOUT_MAYBE, TIMEOUT_SURE };

static int timeout_state(const context_t *x, int64_t slot) {
  int64_t age = slot - x->last_slot;
  if (ra.timeout == 0 || x->state == CTX_IDLE) return TIMEOUT_NO;
  if (age > 16 * (int64_t)(ra.timeout + 1) + 128) return TIMEOUT_SURE;
  if (age > 16 * (int64_t)ra.timeout) return TIMEOUT_MAYBE;
  return TIMEOUT_NO;
}

static void time_out(context_t *x) {
  if (x->state == CTX_OPEN) {
    release_open(x);
    ra.counter[PKT_RA_TIMEOUT]++;
  }
  x->state = CTX_IDLE;
}

void pkt_ra_sweep(long long slot) {
  ra.now = slot;
  for (int q = 0; q < PORTS; q++)
    for (int c = 0; c < CLASSES; c++)
      if (timeout_state(&ra.context[q][c], slot) == TIMEOUT_SURE) time_out(&ra.context[q][c]);
}

/* One descriptor, handled by the first rule of the context table that applies. Returns 1
 * when it completed a packet. */
/* Unicast stamps as at the cell egress port, whatever the context rules do with the cell */
static void check_stamp(int src, int cls, int seq, int epoch) {
  int d;
  if (!ra.stamp_valid[src][cls] || ra.stamp_epoch[src][cls] != epoch) {
    ra.stamp_valid[src][cls] = 1;
    ra.stamp_epoch[src][cls] = epoch;
    ra.stamp_expected[src][cls] = (seq + 1) & 0xffff;
    return;
  }
  d = (seq - ra.stamp_expected[src][cls]) & 0xffff;
  if (d >= 0x8000) {
    ra.counter[PKT_RA_REORDERED]++;
    return;
  }
  ra.counter[PKT_RA_LOST] += d;
  ra.stamp_expected[src][cls] = (seq + 1) & 0xffff;
}

int pkt_ra_desc(int addr, const svBitVecVal *cell, int src, int cls, int mcast, int error, int bad_read,
                int seq, int epoch, long long slot) {
  context_t *x = &ra.context[src & (PORTS - 1)][cls & 1];
  uint8_t *row;
  int q, i, last, bytes, aborted, bad, partial_before;

  addr %= ROWS;
  if (ra.row_state[addr] != ROW_FREE) pkt_error("descriptor for a row in use (addr, state)", addr, ra.row_state[addr], 0);
  row = ra.row[addr];
  for (int b = 0; b < CELL_BYTES; b++) row[b] = (uint8_t)(cell[b / 4] >> (8 * (b % 4)));
  ra.row_state[addr] = ROW_HELD;
  ra.row_bad[addr] = (uint8_t)bad_read;

  q = row[4] | row[5] << 8;
  i = row[6];
  last = row[7] & 1;
  bytes = row[7] >> 1;
  aborted = row[8] & 1;
  bad = i >= ra.max_cells || (last && (bytes == 0 || bytes > PAYLOAD_BYTES)) || (last && i == 0 && bytes < MIN_BYTES);

  if (!mcast && !error) check_stamp(src & (PORTS - 1), cls & 1, seq, epoch);

  /* Inside the sweep window the outcome is known only where the timeout changes nothing */
  switch (timeout_state(x, slot)) {
    case TIMEOUT_SURE: time_out(x); break;
    case TIMEOUT_MAYBE:
      if (x->state == CTX_OPEN || (x->state == CTX_DROPPING && (row[4] | row[5] << 8) == x->number))
        pkt_error("test timing: a cell reached a context the timeout may have taken (source, class)", src, cls, 0);
      break;
    default: break;
  }
  x->last_slot = slot;

  /* Rows in table order. The partial bound looks at the count before the cell, which still
   * holds an open packet that this cell releases. */
  partial_before = ra.partial;
  if (x->state == CTX_OPEN && q != x->number) {
    release_open(x);
    ra.counter[PKT_RA_MISSING]++;
  }
  if (x->state == CTX_DROPPING && q != x->number) x->state = CTX_IDLE;
  if (x->state == CTX_DROPPING) {
    release_cell(addr);
    if (last) x->state = CTX_IDLE;
    return 0;
  }

  if (error || aborted || bad) {
    release_cell(addr);
    release_open(x);
    ra.counter[(error || aborted) ? PKT_RA_ERROR : PKT_RA_INDEX]++;
    drop_context(x, q, last);
    return 0;
  }

  if (x->state == CTX_IDLE) {
    if (i > 0) {
      release_cell(addr);
      ra.counter[PKT_RA_MISSING]++;
      drop_context(x, q, last);
      return 0;
    }
    if (!last && partial_before >= ra.partial_max) {
      release_cell(addr);
      ra.counter[PKT_RA_PARTIAL]++;
      drop_context(x, q, last);
      return 0;
    }
    x->state = CTX_OPEN;
    x->number = q;
    x->next = 1;
    x->cells = 1;
    x->addr[0] = addr;
    ra.partial++;
    if (last) complete(x, src, cls, mcast, bytes, slot);
    return last;
  }

  if (i == x->next) {
    if (!last && partial_before >= ra.partial_max) {
      release_cell(addr);
      release_open(x);
      ra.counter[PKT_RA_PARTIAL]++;
      drop_context(x, q, last);
      return 0;
    }
    x->addr[x->cells++] = addr;
    x->next++;
    ra.partial++;
    if (last) complete(x, src, cls, mcast, bytes, slot);
    return last;
  }

  release_cell(addr);
  release_open(x);
  ra.counter[i < x->next ? PKT_RA_DUPLICATE : PKT_RA_MISSING]++;
  drop_context(x, q, last);
  return 0;
}

/* READS AND RELEASES */

/* Reads go packet by packet, class 0 first at packet boundaries, every cell in index order */
void pkt_ra_read(int addr, long long slot) {
  addr %= ROWS;
  if (!ra.reading) {
    packet_t *first = queue_head(&ra.read_list[0]);
    packet_t *second = queue_head(&ra.read_list[1]);
    if (first && first->addr[0] == addr) {
      ra.reading = first;
      queue_pop(&ra.read_list[0]);
    } else if (second && second->addr[0] == addr) {
      if (first && slot - first->done_slot > PRIORITY_SLACK_SLOTS)
        pkt_error("class 1 packet read while a class 0 packet waited (addr, slots waited)", addr,
                  (int)(slot - first->done_slot), 0);
      ra.reading = second;
      queue_pop(&ra.read_list[1]);
    } else {
      pkt_error("read of a row that does not start the next packet (addr, state)", addr, ra.row_state[addr], 0);
      return;
    }
    ra.read_cells = 0;
  }

  if (ra.reading->addr[ra.read_cells] != addr) {
    pkt_error("read out of order within a packet (addr, expected, cell)", addr, ra.reading->addr[ra.read_cells],
              ra.read_cells);
    return;
  }
  ra.row_state[addr] = ROW_FREE;
  ra.read_cells++;
  if (ra.read_cells == ra.reading->cells) ra.reading = NULL;
}

/* The sweep may take an open context at any slot of its window, and its release is the first
 * sign of it. */
static void timeout_by_release(int addr) {
  for (int q = 0; q < PORTS; q++)
    for (int c = 0; c < CLASSES; c++) {
      context_t *x = &ra.context[q][c];
      if (x->state != CTX_OPEN || timeout_state(x, ra.now) == TIMEOUT_NO) continue;
      for (int k = 0; k < x->cells; k++)
        if (x->addr[k] == addr) {
          time_out(x);
          return;
        }
    }
}

void pkt_ra_release(int addr) {
  addr %= ROWS;
  if (ra.row_state[addr] == ROW_HELD) timeout_by_release(addr);
  if (ra.row_state[addr] != ROW_TO_RELEASE)
    pkt_error("release of a row that is not to be released (addr, state)", addr, ra.row_state[addr], 0);
  else
    ra.row_state[addr] = ROW_FREE;
}

/* LINE */

void pkt_ra_stall_tolerant(int tolerant) { ra.stall_tolerant = tolerant; }

void pkt_ra_count_stall(void) { ra.counter[PKT_RA_STALLS]++; }

/* A packet dropped by a stall never reaches the line */
static void stall_skip(packet_t *p) {
  ra.counter[PKT_RA_STALL_DISCARDS]++;
  if (p->first_bad > 0) ra.counter[PKT_RA_ABORTED]--;
}

static int first_beat_matches(const packet_t *p, const svBitVecVal *data, int lanes, int user) {
  if ((user & 0xff) != (p->src | p->cls << 6 | p->mcast << 7)) return 0;
  for (int b = 0; b < lanes; b++)
    if (((data[b / 4] >> (8 * (b % 4))) & 0xff) != p->data[b]) return 0;
  return 1;
}

/* Packets of one class leave in the order they completed. A packet with a failing cell ends
 * after the cells before it, with tlast and the error bit on its last beat. */
void pkt_ra_line_beat(const svBitVecVal *data, int keep, svBit last, int user) {
  int lanes = 0;
  int error_bit = (user >> 8) & 1;
  int length;

  while (lanes < BEAT_BYTES && ((keep >> lanes) & 1)) lanes++;
  if (keep != (int)((1u << lanes) - 1u) || (!last && lanes != BEAT_BYTES) || lanes == 0)
    pkt_error("line tkeep not a run from byte 0, or partial before tlast (keep, last)", keep, last, 0);

  if (!ra.on_line) {
    packet_queue_t *list = &ra.line_list[(user >> 6) & 1];
    if (ra.stall_tolerant) {
      unsigned k = list->head;
      while (k != list->tail && !first_beat_matches(list->items[k % SEND_QUEUE], data, lanes, user)) k++;
      if (k != list->tail)
        while (list->head != k) {
          stall_skip(queue_head(list));
          queue_pop(list);
        }
    }
    ra.on_line = queue_head(list);
    if (!ra.on_line) {
      pkt_error("packet on the line with none complete in its class (user)", user, 0, 0);
      return;
    }
    queue_pop(list);
    ra.line_bytes = 0;
  }
  if ((user & 0xff) != (ra.on_line->src | ra.on_line->cls << 6 | ra.on_line->mcast << 7))
    pkt_error("line tuser (seen, source, class)", user, ra.on_line->src, ra.on_line->cls);

  length = ra.on_line->first_bad > 0 ? PAYLOAD_BYTES * ra.on_line->first_bad : ra.on_line->bytes;
  for (int b = 0; b < lanes; b++) {
    int offset = ra.line_bytes + b;
    int seen = (int)((data[b / 4] >> (8 * (b % 4))) & 0xff);
    int want = offset < length ? ra.on_line->data[offset] : -1;
    if (seen != want) {
      pkt_error("line byte (offset, seen, expected)", offset, seen, want);
      break;
    }
  }
  ra.line_bytes += lanes;

  if (!last) return;

  /* A stall ends a stored packet at a cell boundary with the error bit */
  if (ra.stall_tolerant && error_bit && ra.on_line->first_bad < 0 && ra.line_bytes % PAYLOAD_BYTES == 0 &&
      ra.line_bytes < length) {
    ra.counter[PKT_RA_ABORTED]++;
    ra.on_line = NULL;
    return;
  }
  if (ra.stall_tolerant && error_bit && ra.on_line->first_bad > 0 && ra.line_bytes % PAYLOAD_BYTES == 0 &&
      ra.line_bytes < length)
    length = ra.line_bytes;
  if (ra.line_bytes != length) pkt_error("line packet length (seen, expected, source)", ra.line_bytes, length, ra.on_line->src);
  if (error_bit != (ra.on_line->first_bad > 0))
    pkt_error("line error bit (seen, source, first failing cell)", error_bit, ra.on_line->src, ra.on_line->first_bad);
  if (!error_bit) ra.counter[PKT_RA_PACKETS]++;
  ra.on_line = NULL;
}

/* Packets a stall dropped at the end of a run, once the line has been idle long enough */
void pkt_ra_stall_flush(void) {
  for (int c = 0; c < CLASSES; c++)
    while (queue_head(&ra.line_list[c])) {
      stall_skip(queue_head(&ra.line_list[c]));
      queue_pop(&ra.line_list[c]);
    }
}

/* END */

/* Rows and packets the unit still owes: reads, releases and packets for the line */
int pkt_ra_busy(void) {
  int busy = ra.reading != NULL || ra.on_line != NULL;
  for (int c = 0; c < CLASSES; c++) {
    busy += (int)(ra.read_list[c].tail - ra.read_list[c].head);
    if (!ra.stall_tolerant) busy += (int)(ra.line_list[c].tail - ra.line_list[c].head);
  }
  for (int r = 0; r < ra.rows; r++) busy += ra.row_state[r] == ROW_TO_RELEASE;
  return busy;
}

/* Every row is free again, except those of open contexts. Returns the rows in error. */
int pkt_ra_finish(void) {
  int wrong = 0;
  for (int r = 0; r < ra.rows; r++)
    if (ra.row_state[r] == ROW_TO_READ || ra.row_state[r] == ROW_TO_RELEASE) {
      if (wrong < 5) pkt_error("row never read or released (addr, state)", r, ra.row_state[r], 0);
      wrong++;
    }
  return wrong;
}
