#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "rsf_pkt_common.h"
#include "rsf_pkt_model.h"

#define CELL_WORDS 32

static int failures;
static int next_row;

static void expect(int condition, const char *what, int value) {
  if (condition) return;
  failures++;
  if (failures <= 20) printf("ERROR model check: %s (%d)\n", what, value);
}

static int byte_of(const svBitVecVal *words, int i) { return (int)((words[i / 4] >> (8 * (i % 4))) & 0xff); }

/* Drive one queued frame through the ingress side of the model */
static int ingress(int port) {
  svBitVecVal data[4];
  int keep, dest, tc, verdict = -1;
  svBit last, mcast;
  while (verdict == -1 && pkt_source_beat(port, data, &keep, &last, &dest, &tc, &mcast))
    verdict = pkt_source_taken(port, 0);
  return verdict;
}

/* Bytes of a packet to the end-to-end scoreboard, 16 a beat */
static void sink_packet(int id, int port, int src, int cls) {
  int length = pkt_packet_length(id);
  for (int offset = 0; offset < length; offset += 16) {
    svBitVecVal data[4];
    int lanes = length - offset < 16 ? length - offset : 16;
    pkt_packet_byte_range(id, offset, lanes, data);
    pkt_sink_beat(port, data, (int)((1u << lanes) - 1u), offset + lanes == length, src | cls << 6, 0);
  }
}

/* Reassembly: descriptors, reads in order and the line, as the unit would do them */
enum { FEED_ALL, FEED_SKIP, FEED_TWICE, FEED_INDEX, FEED_ERROR, FEED_STOP, FEED_BAD_READ };

static int rows_of[LIMIT_CELLS + 1];
static int stamp;

static int feed(int id, int src, int how, int which, long long slot) {
  int cells = pkt_seg_cells(id);
  int done = 0;
  for (int c = 0; c < cells; c++) {
    svBitVecVal cell[CELL_WORDS];
    int row = next_row++ % 2048;
    pkt_seg_cell(id, c, cell);
    if (c == which && how == FEED_STOP) break;
    if (c == which && how == FEED_SKIP) continue;
    if (c == which && how == FEED_INDEX) cell[1] = (cell[1] & ~0x00ff0000u) | 90u << 16;
    rows_of[c] = row;
    done += pkt_ra_desc(row, cell, src, pkt_packet_class(id), 0, c == which && how == FEED_ERROR,
                        c == which && how == FEED_BAD_READ, stamp++, 0, slot + c);
    if (c == which && how == FEED_TWICE) {
      row = next_row++ % 2048;
      done += pkt_ra_desc(row, cell, src, pkt_packet_class(id), 0, 0, 0, stamp - 1, 0, slot + c);
    }
  }
  return done;
}

static void read_all(int id) {
  for (int c = 0; c < pkt_seg_cells(id); c++) pkt_ra_read(rows_of[c], 0);
}

static void line_packet(int id, int src, int bytes, int error_bit) {
  for (int offset = 0; offset < bytes; offset += 16) {
    svBitVecVal data[4];
    int lanes = bytes - offset < 16 ? bytes - offset : 16;
    int last = offset + lanes == bytes;
    pkt_packet_byte_range(id, offset, lanes, data);
    pkt_ra_line_beat(data, (int)((1u << lanes) - 1u), last,
                     src | pkt_packet_class(id) << 6 | (last && error_bit) << 8);
  }
}

static void release_all(void) {
  for (int r = 0; r < 2048; r++)
    if (pkt_ra_row_due(r)) pkt_ra_release(r);
}

/* SEGMENTATION AND REASSEMBLY ROUND TRIP */

static void round_trip(int length, int src, int dest, int tc) {
  int id = pkt_send(src, dest, tc, length, PKT_FAULT_NONE);
  int cells = pkt_cells_of(length);
  long long packets = pkt_ra_counter(PKT_RA_PACKETS);

  expect(ingress(src) == id, "frame accepted at ingress", length);
  expect(pkt_seg_cells(id) == cells, "cell count", length);
  for (int c = 0; c < cells; c++) {
    svBitVecVal cell[CELL_WORDS];
    int check = 0;
    int last = c == cells - 1;
    pkt_seg_cell(id, c, cell);
    for (int i = 0; i < 15; i++) check ^= byte_of(cell, i);
    expect((cell[0] & 0xf) == 1, "header version", c);
    expect((int)((cell[0] >> 5) & 7) == tc, "header traffic class", c);
    expect((int)((cell[0] >> 8) & 0x3ff) == dest, "header destination", c);
    expect(check == byte_of(cell, 15), "header check byte", c);
    expect((int)(cell[1] & 0xffff) == pkt_packet_number(id), "packet number", c);
    expect(byte_of(cell, 6) == c, "cell index", c);
    expect((byte_of(cell, 7) & 1) == last, "last flag", c);
    expect((byte_of(cell, 7) >> 1) == (last ? length - PAYLOAD_BYTES * (cells - 1) : 0), "last-cell bytes", c);
    expect(byte_of(cell, 8) == 0, "aborted flag", c);
    for (int i = 0; i < PAYLOAD_BYTES; i++) {
      svBitVecVal word[1];
      int offset = c * PAYLOAD_BYTES + i;
      int want = 0;
      if (offset < length) {
        pkt_packet_byte_range(id, offset, 1, word);
        want = (int)(word[0] & 0xff);
      }
      if (byte_of(cell, 16 + i) != want) {
        expect(0, "payload byte", offset);
        break;
      }
    }
  }
  expect(feed(id, src, FEED_ALL, -1, 0) == 1, "one packet completed", length);
  read_all(id);
  line_packet(id, src, length, 0);
  expect(pkt_ra_counter(PKT_RA_PACKETS) == packets + 1, "packet counted on the line", length);
  sink_packet(id, dest, src, tc & 1);
}

/* ERROR CASES AT REASSEMBLY */

static void broken_then_clean(int how, int counter, int which, const char *what) {
  int first = pkt_send(3, 9, 1, 5 * PAYLOAD_BYTES - 7, PKT_FAULT_NONE);
  int second = pkt_send(3, 9, 1, 3 * PAYLOAD_BYTES + 1, PKT_FAULT_NONE);
  long long before = pkt_ra_counter(counter);
  long long slot = 1000 * (long long)how + 100000;
  int completed;

  ingress(3);
  ingress(3);
  completed = feed(first, 3, how, which, slot);
  if (how == FEED_STOP) {
    slot += 16 * 3 + 129 + 10;
    pkt_ra_sweep(slot);
  }
  if (how == FEED_BAD_READ) {
    read_all(first);
    line_packet(first, 3, which * PAYLOAD_BYTES, 1);
    completed--;
  }
  release_all();
  completed += feed(second, 3, FEED_ALL, -1, slot + 10);
  expect(completed == 1, what, completed);
  expect(pkt_ra_counter(counter) == before + 1, what, (int)(pkt_ra_counter(counter) - before));
  read_all(second);
  line_packet(second, 3, pkt_packet_length(second), 0);
  release_all();
  expect(pkt_ra_busy() == 0, what, 1000 + pkt_ra_busy());
  expect(pkt_ra_partial() == 0, "no cells held open", pkt_ra_partial());
  sink_packet(second, 9, 3, 1);
}

/* Three packets open in three contexts against a bound of 6 cells */
static void partial_bound(void) {
  long long before = pkt_ra_counter(PKT_RA_PARTIAL);
  int ids[3];
  pkt_ra_settings(2, 6);
  for (int k = 0; k < 3; k++) {
    ids[k] = pkt_send(10 + k, 9, 0, 4 * PAYLOAD_BYTES, PKT_FAULT_NONE);
    ingress(10 + k);
  }
  for (int k = 0; k < 3; k++) feed(ids[k], 10 + k, FEED_STOP, k == 2 ? 1 : 3, 200000);
  expect(pkt_ra_partial() == 6, "partial count at the bound", pkt_ra_partial());
  expect(pkt_ra_counter(PKT_RA_PARTIAL) == before + 1, "third packet discarded at the bound",
         (int)(pkt_ra_counter(PKT_RA_PARTIAL) - before));
  pkt_ra_sweep(200000 + 16 * 3 + 129 + 10);
  expect(pkt_ra_partial() == 0, "open packets timed out", pkt_ra_partial());
  release_all();
  pkt_ra_settings(1024, 2 * 8 * 83);
}

/* Single-cell packets of one context with stamps 500, 502, 501, and 9 under a new epoch */
static void stamps(void) {
  static const int seq[4] = {500, 502, 501, 9};
  long long lost = pkt_ra_counter(PKT_RA_LOST);
  long long reordered = pkt_ra_counter(PKT_RA_REORDERED);
  for (int k = 0; k < 4; k++) {
    int id = pkt_send(20, 9, 0, 64 + 10 * k, PKT_FAULT_NONE);
    svBitVecVal cell[CELL_WORDS];
    ingress(20);
    pkt_seg_cell(id, 0, cell);
    rows_of[0] = next_row++ % 2048;
    expect(pkt_ra_desc(rows_of[0], cell, 20, 0, 0, 0, 0, seq[k], k == 3, 300000 + k) == 1, "single-cell packet", k);
    read_all(id);
    line_packet(id, 20, pkt_packet_length(id), 0);
    sink_packet(id, 9, 20, 0);
  }
  expect(pkt_ra_counter(PKT_RA_LOST) == lost + 1, "stamp gap of one", (int)(pkt_ra_counter(PKT_RA_LOST) - lost));
  expect(pkt_ra_counter(PKT_RA_REORDERED) == reordered + 1, "stamp behind",
         (int)(pkt_ra_counter(PKT_RA_REORDERED) - reordered));
}

/* INGRESS */

static void ingress_faults(void) {
  int id, merged, next;

  pkt_send(5, 6, 0, 0, PKT_FAULT_SHORT);
  expect(ingress(5) == -2 - PKT_DROP_SHORT, "short frame dropped", 0);
  id = pkt_send(5, 6, 0, 0, PKT_FAULT_LONG);
  expect(ingress(5) == -2 - PKT_DROP_LONG, "long frame dropped", 0);
  expect(pkt_seg_cells(id) == 83, "long frame sends 82 cells and an abort cell", pkt_seg_cells(id));
  {
    svBitVecVal cell[CELL_WORDS];
    pkt_seg_cell(id, 82, cell);
    expect(byte_of(cell, 6) == 82 && (byte_of(cell, 7) & 1) && byte_of(cell, 8) == 1, "abort cell fields", 82);
    expect(byte_of(cell, 16) == 0 && byte_of(cell, 127) == 0, "abort cell payload zero", 0);
  }
  pkt_send(5, 6, 0, 0, PKT_FAULT_DEST);
  expect(ingress(5) == -2 - PKT_DROP_HEADER, "bad destination dropped", 0);
  pkt_send(5, 6, 0, 2000, PKT_FAULT_KEEP);
  expect(ingress(5) == -2 - PKT_DROP_FRAMING, "broken tkeep dropped", 0);
  expect(pkt_port_count(5, PKT_PORT_SHORT_DROPS) == 1 && pkt_port_count(5, PKT_PORT_LONG_DROPS) == 1 &&
             pkt_port_count(5, PKT_PORT_HEADER_DROPS) == 1 && pkt_port_count(5, PKT_PORT_FRAMING_DROPS) == 1,
         "ingress drops counted once each", 0);

  merged = pkt_send(5, 6, 0, 320, PKT_FAULT_NO_LAST);
  next = pkt_send(5, 7, 0, 200, PKT_FAULT_NONE);
  expect(next == merged, "packet after a missing tlast joins the frame", next);
  id = ingress(5);
  expect(id == merged && pkt_packet_length(id) == 520, "merged frame accepted whole", pkt_packet_length(id));
  sink_packet(id, 6, 5, 0);
}

/* A packet cut by an IM restart is counted at its port and expects no copy */
static void cut_packet(void) {
  svBitVecVal data[4];
  int keep, dest, tc;
  svBit last, mcast;
  int id = pkt_send(30, 31, 0, 500, PKT_FAULT_NONE);
  long long expected = pkt_count(PKT_COPIES_EXPECTED);
  long long packets = pkt_port_count(30, PKT_PORT_PACKETS);

  expect(pkt_cut_port(30) == 0, "nothing cut before the first beat", 0);
  pkt_source_beat(30, data, &keep, &last, &dest, &tc, &mcast);
  pkt_source_taken(30, 0);
  expect(pkt_cut_port(30) == 1, "packet cut after its first beat", 0);
  expect(ingress(30) == -2 - PKT_DROPS, "cut packet ends dropped", 0);
  expect(pkt_port_count(30, PKT_PORT_RESTART_DISCARDS) == 1, "cut packet counted once",
         (int)pkt_port_count(30, PKT_PORT_RESTART_DISCARDS));
  expect(pkt_port_count(30, PKT_PORT_PACKETS) == packets, "cut packet not counted as sent", 0);
  expect(pkt_count(PKT_COPIES_EXPECTED) == expected, "no copy expected of a cut packet", 0);
  expect(pkt_frame_state(id) == 2, "cut packet state", pkt_frame_state(id));
}

/* The first bytes of a packet to the scoreboard, with the error bit and mcast as given */
static void sink_start(int id, int port, int src, int bytes, int error_bit, int mcast, int corrupt) {
  for (int offset = 0; offset < bytes; offset += 16) {
    svBitVecVal data[4];
    int lanes = bytes - offset < 16 ? bytes - offset : 16;
    int last = offset + lanes == bytes;
    pkt_packet_byte_range(id, offset, lanes, data);
    if (corrupt && offset == 32) data[0] ^= 1u;
    pkt_sink_beat(port, data, (int)((1u << lanes) - 1u), last,
                  src | pkt_packet_class(id) << 6 | mcast << 7 | (last && error_bit) << 8, 0);
  }
}

int pkt_model_check(void) {
  static const int sizes[] = {64, 65, 111, 112, 113, 224, 225, 1500, 9103, 9104, 9105, 9215, 9216};
  long long lost;
  int flagged;

  failures = 0;
  expect((unsigned)pkt_crc32_check_value() == 0xcbf43926u, "zlib crc32 check value", pkt_crc32_check_value());

  pkt_init(7, 8, 8, 9216);
  pkt_keep_frames(1);
  pkt_set_class_map(0xaa);
  pkt_ra_init(9, 8, 83, 2048);
  for (unsigned i = 0; i < sizeof sizes / sizeof sizes[0]; i++) round_trip(sizes[i], 2, 9, 0);
  for (int i = 0; i < 60; i++) round_trip(64 + pkt_random(9216 - 64 + 1), pkt_random(64), 9, pkt_random(2));

  broken_then_clean(FEED_SKIP, PKT_RA_MISSING, 2, "cell missing in the middle");
  broken_then_clean(FEED_SKIP, PKT_RA_MISSING, 4, "last cell missing");
  broken_then_clean(FEED_TWICE, PKT_RA_DUPLICATE, 1, "cell repeated");
  broken_then_clean(FEED_INDEX, PKT_RA_INDEX, 3, "index beyond the largest packet");
  broken_then_clean(FEED_ERROR, PKT_RA_ERROR, 2, "descriptor with its error set");
  broken_then_clean(FEED_BAD_READ, PKT_RA_ABORTED, 2, "cell failing at its read");
  pkt_ra_settings(2, 2 * 8 * 83);
  broken_then_clean(FEED_STOP, PKT_RA_TIMEOUT, 3, "packet timed out");
  pkt_ra_settings(1024, 2 * 8 * 83);
  partial_bound();
  stamps();
  expect(pkt_ra_finish() == 0, "every row read or released", 0);

  ingress_faults();

  /* The scoreboard must count an overtaken packet lost and flag one never accepted */
  pkt_set_quiet(1);
  {
    int errors = pkt_errors();
    int a = pkt_send(1, 2, 0, 100, PKT_FAULT_NONE);
    int b = pkt_send(1, 2, 0, 300, PKT_FAULT_NONE);
    int c;
    ingress(1);
    ingress(1);
    lost = pkt_count(PKT_COPIES_LOST);
    sink_packet(b, 2, 1, 0);
    expect(pkt_count(PKT_COPIES_LOST) == lost + 1, "packet overtaken counted lost", a);
    c = pkt_send(1, 2, 0, 300, PKT_FAULT_NONE);
    sink_packet(c, 2, 1, 0);
    expect(pkt_errors() == errors + 1, "packet never accepted flagged", pkt_errors() - errors);
    flagged = pkt_errors() - errors;
    ingress(1);
    sink_packet(c, 2, 1, 0);

    /* An aborted packet must start a copy its flow expects, and the mcast bit must match */
    {
      int d = pkt_send(1, 2, 0, 400, PKT_FAULT_NONE);
      ingress(1);
      errors = pkt_errors();
      sink_start(d, 2, 1, 2 * PAYLOAD_BYTES, 1, 0, 0);
      expect(pkt_errors() == errors, "aborted packet starting its copy accepted", pkt_errors() - errors);
      sink_start(d, 2, 1, 2 * PAYLOAD_BYTES, 1, 0, 1);
      expect(pkt_errors() == errors + 1, "aborted packet with other bytes flagged", pkt_errors() - errors);
      sink_start(d, 2, 1, PAYLOAD_BYTES + 16, 1, 0, 0);
      expect(pkt_errors() == errors + 2, "aborted packet inside a cell flagged", pkt_errors() - errors);
      sink_start(d, 2, 1, pkt_packet_length(d), 0, 1, 0);
      expect(pkt_errors() == errors + 3, "unicast packet with the mcast bit flagged", pkt_errors() - errors);
      flagged += pkt_errors() - errors;
    }
  }
  pkt_set_quiet(0);
  cut_packet();

  expect(pkt_close_flows() == 3, "copies left, the three at the bound", 0);
  expect(pkt_count(PKT_COPIES_LOST) == 7 + 1 + 3, "copies lost", (int)pkt_count(PKT_COPIES_LOST));
  return failures + pkt_errors() - flagged;
}
