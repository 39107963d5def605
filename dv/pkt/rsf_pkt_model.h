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
  PKT_FAULT_LONG,       /* more bytes than the largest packet */
  PKT_FAULT_NO_LAST,    /* tlast left off, so the frame runs into the next packet */
  PKT_FAULT_DEST,       /* unicast tdest not below the port count */
  PKT_FAULT_KEEP,       /* tkeep broken on one beat */
  PKT_FAULTS
};

/* Drop reasons at ingress, in the order of the segmenter counters */
enum { PKT_DROP_HEADER, PKT_DROP_FRAMING, PKT_DROP_SHORT, PKT_DROP_LONG, PKT_DROPS };

/* Segmenter counters of one port, by register offset / 4 */
enum {
  PKT_PORT_PACKETS,
  PKT_PORT_HEADER_DROPS,
  PKT_PORT_FRAMING_DROPS,
  PKT_PORT_SHORT_DROPS,
  PKT_PORT_LONG_DROPS,
  PKT_PORT_ABORT_CELLS,
  PKT_PORT_RESTART_DISCARDS,  /* packets cut by a restart of the port's IM */
  PKT_PORT_COUNTS
};

/* Reassembly counters of one port, by register offset / 4 */
enum {
  PKT_RA_PACKETS,
  PKT_RA_MISSING,
  PKT_RA_DUPLICATE,
  PKT_RA_INDEX,
  PKT_RA_ERROR,
  PKT_RA_TIMEOUT,
  PKT_RA_PARTIAL,
  PKT_RA_ABORTED,
  PKT_RA_STALL_DISCARDS,
  PKT_RA_STALLS,
  PKT_RA_LOST = 12,
  PKT_RA_REORDERED,
  PKT_RA_COUNTS
};

/* Totals of pkt_count */
enum {
  PKT_GENERATED,
  PKT_FRAMES,           /* frames seen at ingress, delimited by tlast */
  PKT_ACCEPTED,
  PKT_COPIES_EXPECTED,  /* one per port of an accepted packet's map */
  PKT_COPIES_DELIVERED,
  PKT_COPIES_LOST,      /* expected copies that never arrived */
  PKT_COPIES_ABORTED,   /* ended on the line with the error bit */
  PKT_BYTES_DELIVERED,
  PKT_COUNTS
};

/* Settings and traffic */
void pkt_init(int seed, int modules, int ports_per_module, int max_bytes);
void pkt_keep_frames(int keep);
void pkt_set_traffic(int pattern, int bursty, double load, int tc_mask, int size_min, int size_max);
void pkt_set_class_map(int class_map);
void pkt_mc_set_traffic(double fraction, int group_first, int group_count);
void pkt_mc_set_map(int group, int low, int high);
void pkt_frame_either(int id, int class_map, int low, int high);
int pkt_random(int n);

void pkt_generate(long long cycle);
int pkt_send(int src, int dest, int tc, int length, int fault);
int pkt_send_exact(int src, int dest, int tc, int length, int keep_beat);
int pkt_send_mcast(int src, int group, int tc, int length);

/* Line card side: beats of the frames queued at a source port */
int pkt_line_backlog(int port);
int pkt_source_beat(int port, svBitVecVal *data, int *keep, svBit *last, int *dest, int *tc,
                    svBit *mcast);
int pkt_source_frame(int port);
int pkt_ingest(int port);
int pkt_source_taken(int port, long long cycle);
int pkt_cut_port(int port);
void pkt_frame_release(int id);

/* Egress side: every beat taken from an output port, tuser as on the port */
void pkt_sink_beat(int port, const svBitVecVal *data, int keep, svBit last, int user, long long cycle);
int pkt_copies_pending(void);
int pkt_close_flows(void);
void pkt_restart(void);

/* Results */
int pkt_errors(void);
void pkt_set_quiet(int quiet);
long long pkt_count(int which);
long long pkt_drops_expected(int reason);
long long pkt_port_count(int port, int which);
int pkt_port_out(int port);
int pkt_port_lost(int port);
int pkt_port_aborted(int port);
int pkt_source_lost(int port);
double pkt_latency_mean(void);
double pkt_latency_max(void);

/* Segmentation reference */
int pkt_cells_of(int length);
int pkt_seg_cells(int id);
int pkt_seg_cells_by_beat(int id, int beat);
void pkt_seg_cell(int id, int index, svBitVecVal *cell);
int pkt_packet_length(int id);
int pkt_packet_number(int id);
int pkt_packet_class(int id);
int pkt_frame_outcome(int id, int port);
int pkt_frame_state(int id);
void pkt_frame_show(int id);
void pkt_packet_byte_range(int id, int first, int count, svBitVecVal *bytes);

/* Reassembly reference for one egress port, on the rows of a stand-in output buffer */
void pkt_ra_init(int port, int modules, int max_cells, int rows);
void pkt_ra_settings(int timeout_units, int partial_max);
int pkt_ra_desc(int addr, const svBitVecVal *cell, int src, int cls, int mcast, int error, int bad_read,
                int seq, int epoch, long long slot);
void pkt_ra_sweep(long long slot);
void pkt_ra_read(int addr, long long slot);
void pkt_ra_release(int addr);
void pkt_ra_line_beat(const svBitVecVal *data, int keep, svBit last, int user);
void pkt_ra_stall_tolerant(int tolerant);
void pkt_ra_count_stall(void);
void pkt_ra_stall_flush(void);
int pkt_ra_row_due(int addr);
int pkt_ra_busy(void);
int pkt_ra_partial(void);
long long pkt_ra_counter(int which);
int pkt_ra_finish(void);

/* Register addresses */
void pkt_regs_config(int ports);
int pkt_reg(int which, int index);
int pkt_segmenter_counter(int port, int which);
int pkt_reassembly_counter(int port, int which);
int pkt_fault_reg(int which, int index);
int pkt_om_buffer_reg(int om, int offset);

/* zlib crc32 over bytes given low byte first, and the fixed check value */
int pkt_crc32(const svBitVecVal *bytes, int count);
int pkt_crc32_check_value(void);
int pkt_model_check(void);

#ifdef __cplusplus
}
#endif

#endif
