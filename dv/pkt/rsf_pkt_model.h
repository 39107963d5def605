#ifndef RSF_PKT_MODEL_H
#define RSF_PKT_MODEL_H

#include "svdpi.h"

#ifdef __cplusplus
extern "C" {
#endif

/* Faults a test can put on a packet at the line card */
enum {
  PKT_FAULT_NONE,
  PKT_FAULT_SHORT,      /* fewer bytes than the minimum */
  PKT_FAULT_LONG,       /* more bytes than the maximum */
  PKT_FAULT_NO_LAST,    /* tlast left off, so the frame runs into the next packet */
  PKT_FAULT_DEST,       /* unicast tdest not below the port count */
  PKT_FAULT_KEEP,       /* tkeep not contiguous from byte 0 on the last beat */
  PKT_FAULTS
};

/* Reasons a packet is discarded, at ingress or at reassembly */
enum {
  PKT_DROP_SHORT,
  PKT_DROP_LONG,
  PKT_DROP_HEADER,
  PKT_DROP_NO_PATH,
  PKT_DROP_MISSING,
  PKT_DROP_DUPLICATE,
  PKT_DROP_INDEX,
  PKT_DROP_CRC,
  PKT_DROP_TIMEOUT,
  PKT_DROP_BOUND,
  PKT_DROPS
};

/* Totals of pkt_count */
enum {
  PKT_GENERATED,
  PKT_FRAMES,           /* frames seen at ingress, delimited by tlast */
  PKT_ACCEPTED,
  PKT_COPIES_EXPECTED,  /* one per port of an accepted packet's map */
  PKT_COPIES_DELIVERED,
  PKT_COPIES_LOST,      /* expected copies that never arrived */
  PKT_BYTES_DELIVERED,
  PKT_WINDOW_OFFERED,   /* bytes generated inside the window */
  PKT_WINDOW_DELIVERED,
  PKT_COUNTS
};

/* Traffic patterns */
enum { PKT_PATTERN_UNIFORM, PKT_PATTERN_TRANS_DIAGONAL, PKT_PATTERN_BI_DIAGONAL, PKT_PATTERN_SPREAD };

/* Settings and traffic */
void pkt_init(int seed, int modules, int ports_per_module);
void pkt_set_traffic(int pattern, int bursty, double load, int tc_mask, int size_min, int size_max);
void pkt_set_class_map(int class_map);
void pkt_set_window(long long start_cycle, long long end_cycle);
void pkt_mc_set_traffic(double fraction, int group_first, int group_count);
void pkt_mc_set_map(int group, int low, int high);
void pkt_mc_random_map(int group, int fanout);
int pkt_random(int n);

void pkt_generate(long long cycle);
int pkt_send(int src, int dest, int tc, int length, int fault);
int pkt_send_mcast(int src, int group, int tc, int length);

/* Line card side: beats of the packets queued at a source port */
int pkt_line_backlog(int port);
int pkt_source_beat(int port, svBitVecVal *data, int *keep, svBit *last, int *dest, int *tc,
                    svBit *mcast);
int pkt_source_taken(int port, long long cycle);

/* Egress side: every beat taken from an output port */
void pkt_sink_beat(int port, const svBitVecVal *data, int keep, svBit last, int src, int cls,
                   long long cycle);
int pkt_close_flows(void);
void pkt_restart(void);

/* Results */
int pkt_errors(void);
void pkt_set_quiet(int quiet);
long long pkt_count(int which);
long long pkt_drops_expected(int reason);
int pkt_port_out(int port);
double pkt_latency_mean(void);
double pkt_latency_max(void);

/* Segmentation reference: the cells of one packet, and the bytes of one of them */
int pkt_cells_of(int length);
void pkt_cell_bytes(int id, int index, svBitVecVal *cell);
int pkt_packet_length(int id);
int pkt_packet_number(int id);
void pkt_packet_byte_range(int id, int first, int count, svBitVecVal *bytes);
void pkt_set_packet_number(int id, int number);

/* Reassembly reference for one egress port */
void pkt_ra_init(int timeout_cycles, int bound_cells);
int pkt_ra_cell(int src, int cls, const svBitVecVal *cell, int crc_ok, long long cycle);
void pkt_ra_tick(long long cycle);
int pkt_ra_expected_count(void);
int pkt_model_check(void);
void pkt_ra_sink_beat(const svBitVecVal *data, int keep, svBit last, int src, int cls);
long long pkt_ra_drops(int reason);
int pkt_ra_open_cells(void);

/* zlib crc32 over bytes given low byte first, and the fixed check value */
int pkt_crc32(const svBitVecVal *bytes, int count);
int pkt_crc32_check_value(void);
int pkt_model_check(void);

#ifdef __cplusplus
}
#endif

#endif
