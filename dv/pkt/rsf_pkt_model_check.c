#include <stdint.h>
#include <stdio.h>
#include <string.h>

#include "rsf_pkt_model.h"

#define CELL_WORDS 32
#define PAYLOAD_BYTES 112

static int failures;

static void expect(int condition, const char *what, int value) {
  if (condition) return;
  failures++;
  if (failures <= 20) printf("ERROR model check: %s (%d)\n", what, value);
}

static int byte_of(const svBitVecVal *words, int i) { return (int)((words[i / 4] >> (8 * (i % 4))) & 0xff); }

/* Drive one queued frame through the ingress side of the model */
static int ingress(int port, long long cycle) {
  svBitVecVal data[4];
  int keep, dest, tc, verdict = -1;
  svBit last, mcast;
  while (verdict == -1 && pkt_source_beat(port, data, &keep, &last, &dest, &tc, &mcast))
    verdict = pkt_source_taken(port, cycle);
  return verdict;
}

/* Feed the bytes of a packet to a sink, 16 a beat */
static void sink_packet(int id, int port, int src, int cls, int to_reassembly) {
  int length = pkt_packet_length(id);
  for (int offset = 0; offset < length; offset += 16) {
    svBitVecVal data[4];
    int lanes = length - offset < 16 ? length - offset : 16;
    pkt_packet_byte_range(id, offset, lanes, data);
    if (to_reassembly)
      pkt_ra_sink_beat(data, (int)((1u << lanes) - 1u), offset + lanes == length, src, cls);
    else
      pkt_sink_beat(port, data, (int)((1u << lanes) - 1u), offset + lanes == length, src, cls, 0);
  }
}

static int cell_seg(const svBitVecVal *cell, int *index, int *last, int *last_bytes) {
  uint32_t seg = cell[1];
  *index = (int)((seg >> 16) & 0xff);
  *last = (int)((seg >> 24) & 1);
  *last_bytes = (int)((seg >> 25) & 0x7f);
  return (int)(seg & 0xffff);
}

/* Cells of one packet into the reassembly reference, with one of them changed */
enum { FEED_ALL, FEED_SKIP, FEED_TWICE, FEED_INDEX, FEED_CRC, FEED_STOP };

static int feed(int id, int src, int cls, int how, int which, long long cycle) {
  int cells = pkt_cells_of(pkt_packet_length(id));
  int done = 0;
  for (int c = 0; c < cells; c++) {
    svBitVecVal cell[CELL_WORDS];
    pkt_cell_bytes(id, c, cell);
    if (c == which && how == FEED_STOP) break;
    if (c == which && how == FEED_SKIP) continue;
    if (c == which && how == FEED_INDEX) cell[1] = (cell[1] & ~0x00ff0000u) | (uint32_t)(c - 2) << 16;
    done += pkt_ra_cell(src, cls, cell, !(c == which && how == FEED_CRC), cycle + c);
    if (c == which && how == FEED_TWICE) done += pkt_ra_cell(src, cls, cell, 1, cycle + c);
  }
  return done;
}

/* SEGMENTATION AND REASSEMBLY ROUND TRIP */

static void round_trip(int length, int src, int dest, int tc) {
  int id = pkt_send(src, dest, tc, length, PKT_FAULT_NONE);
  int accepted = ingress(src, 0);
  int cells = pkt_cells_of(length);
  int completed = 0;

  expect(accepted == id, "frame accepted at ingress", length);
  expect(pkt_packet_length(id) == length, "frame length", length);
  expect(cells == (length + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES, "cell count", length);
  for (int c = 0; c < cells; c++) {
    svBitVecVal cell[CELL_WORDS];
    int index, last, last_bytes, number, check = 0;
    pkt_cell_bytes(id, c, cell);
    number = cell_seg(cell, &index, &last, &last_bytes);
    for (int i = 0; i < 15; i++) check ^= byte_of(cell, i);
    expect((cell[0] & 0xf) == 1, "header version", c);
    expect(((cell[0] >> 5) & 7) == (uint32_t)tc, "header traffic class", c);
    expect(((cell[0] >> 8) & 0x3ff) == (uint32_t)dest, "header destination", c);
    expect(check == byte_of(cell, 15), "header check byte", c);
    expect(number == pkt_packet_number(id), "packet number", number);
    expect(index == c, "cell index", index);
    expect(last == (c == cells - 1), "last flag", c);
    if (last) expect(last_bytes == length - PAYLOAD_BYTES * (cells - 1), "last-cell bytes", last_bytes);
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
    completed += pkt_ra_cell(src, tc & 1, cell, 1, c);
  }
  expect(completed == 1, "one packet completed", length);
  expect(pkt_ra_expected_count() == 1, "one packet expected from reassembly", length);
  sink_packet(id, dest, src, tc & 1, 1);
  sink_packet(id, dest, src, tc & 1, 0);
}

/* ERROR CASES AT REASSEMBLY */

static void broken_then_clean(int how, int reason, int which, const char *what) {
  int first = pkt_send(3, 9, 1, 5 * PAYLOAD_BYTES - 7, PKT_FAULT_NONE);
  int second = pkt_send(3, 9, 1, 3 * PAYLOAD_BYTES + 1, PKT_FAULT_NONE);
  long long before = pkt_ra_drops(reason);
  int completed;

  ingress(3, 0);
  ingress(3, 0);
  completed = feed(first, 3, 1, how, which, 100);
  if (how == FEED_STOP) pkt_ra_tick(100 + 2000);
  completed += feed(second, 3, 1, FEED_ALL, -1, how == FEED_STOP ? 3000 : 200);
  expect(completed == 1, what, completed);
  expect(pkt_ra_drops(reason) == before + 1, what, (int)(pkt_ra_drops(reason) - before));
  expect(pkt_ra_expected_count() == 1, "only the clean packet expected", pkt_ra_expected_count());
  sink_packet(second, 9, 3, 1, 1);
  sink_packet(second, 9, 3, 1, 0);
  expect(pkt_ra_open_cells() == 0, "no cells left open", pkt_ra_open_cells());
}

/* INGRESS AND SCOREBOARD */

static void ingress_faults(void) {
  int merged, next, id;
  pkt_send(5, 6, 0, 0, PKT_FAULT_SHORT);
  expect(ingress(5, 0) == -2 - PKT_DROP_SHORT, "short frame dropped", 0);
  pkt_send(5, 6, 0, 0, PKT_FAULT_LONG);
  expect(ingress(5, 0) == -2 - PKT_DROP_LONG, "long frame dropped", 0);
  pkt_send(5, 6, 0, 0, PKT_FAULT_DEST);
  expect(ingress(5, 0) == -2 - PKT_DROP_HEADER, "bad destination dropped", 0);
  expect(pkt_drops_expected(PKT_DROP_SHORT) == 1 && pkt_drops_expected(PKT_DROP_LONG) == 1 &&
             pkt_drops_expected(PKT_DROP_HEADER) == 1,
         "ingress drops counted once each", 0);

  merged = pkt_send(5, 6, 0, 320, PKT_FAULT_NO_LAST);
  next = pkt_send(5, 7, 0, 200, PKT_FAULT_NONE);
  expect(next == merged, "packet after a missing tlast joins the frame", next);
  id = ingress(5, 0);
  expect(id == merged && pkt_packet_length(id) == 520, "merged frame accepted whole", pkt_packet_length(id));
  sink_packet(id, 6, 5, 0, 0);
}

int pkt_model_check(void) {
  static const int sizes[] = {64, 65, 111, 112, 113, 224, 225, 1500, 9103, 9104, 9105, 9215, 9216};
  long long lost;
  int flagged;

  failures = 0;
  expect((unsigned)pkt_crc32_check_value() == 0xcbf43926u, "zlib crc32 check value", pkt_crc32_check_value());

  pkt_init(7, 8, 8);
  pkt_set_class_map(0xaa);
  pkt_ra_init(1000, 0);
  for (unsigned i = 0; i < sizeof sizes / sizeof sizes[0]; i++) round_trip(sizes[i], 2, 40, 0);
  for (int i = 0; i < 60; i++) round_trip(64 + pkt_random(9216 - 64 + 1), pkt_random(64), pkt_random(64), pkt_random(2));

  broken_then_clean(FEED_SKIP, PKT_DROP_MISSING, 2, "cell missing in the middle");
  broken_then_clean(FEED_SKIP, PKT_DROP_MISSING, 4, "last cell missing");
  broken_then_clean(FEED_TWICE, PKT_DROP_DUPLICATE, 1, "cell duplicated");
  broken_then_clean(FEED_INDEX, PKT_DROP_INDEX, 3, "wrong index");
  broken_then_clean(FEED_CRC, PKT_DROP_CRC, 2, "cell failing its CRC");
  broken_then_clean(FEED_STOP, PKT_DROP_TIMEOUT, 3, "packet timed out");

  ingress_faults();

  /* The scoreboard must count an overtaken packet lost and flag one never accepted */
  pkt_set_quiet(1);
  {
    int errors = pkt_errors();
    int a = pkt_send(1, 2, 0, 100, PKT_FAULT_NONE);
    int b = pkt_send(1, 2, 0, 300, PKT_FAULT_NONE);
    int c;
    ingress(1, 0);
    ingress(1, 0);
    lost = pkt_count(PKT_COPIES_LOST);
    sink_packet(b, 2, 1, 0, 0);
    expect(pkt_count(PKT_COPIES_LOST) == lost + 1, "packet overtaken counted lost", a);
    c = pkt_send(1, 2, 0, 300, PKT_FAULT_NONE);
    sink_packet(c, 2, 1, 0, 0);
    expect(pkt_errors() == errors + 1, "packet never accepted flagged", pkt_errors() - errors);
    flagged = pkt_errors() - errors;
    ingress(1, 0);
    sink_packet(c, 2, 1, 0, 0);
  }
  pkt_set_quiet(0);

  expect(pkt_close_flows() == 0, "no copy left expected", 0);
  expect(pkt_count(PKT_COPIES_LOST) == 7, "copies lost, six broken and one overtaken",
         (int)pkt_count(PKT_COPIES_LOST));
  expect(pkt_count(PKT_COPIES_DELIVERED) == pkt_count(PKT_COPIES_EXPECTED) - 7, "copies delivered",
         (int)pkt_count(PKT_COPIES_DELIVERED));
  return failures + pkt_errors() - flagged;
}
