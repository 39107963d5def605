package rsf_pkt_tb_pkg;

  // ---------------------------------------------------------------- TRAFFIC
  typedef enum int {
    FAULT_NONE,
    FAULT_SHORT,
    FAULT_LONG,
    FAULT_NO_LAST,
    FAULT_DEST,
    FAULT_KEEP
  } fault_e;

  typedef enum int {
    DROP_HEADER,
    DROP_FRAMING,
    DROP_SHORT,
    DROP_LONG,
    DROP_REASONS
  } drop_e;

  // Segmenter counters by register offset / 4
  typedef enum int {
    SEG_PACKETS,
    SEG_HEADER_DROPS,
    SEG_FRAMING_DROPS,
    SEG_SHORT_DROPS,
    SEG_LONG_DROPS,
    SEG_ABORT_CELLS,
    SEG_COUNTERS
  } seg_counter_e;

  // Packets cut by a restart of the port's IM, by offset / 4 of the segmenter window. Only the
  // restart tests read it, because the other builds and benches have no counter there.
  localparam int SEG_RESTART_DISCARDS = 6;

  // Reassembly counters by register offset / 4
  typedef enum int {
    RA_PACKETS,
    RA_MISSING,
    RA_DUPLICATE,
    RA_INDEX,
    RA_ERROR,
    RA_TIMEOUT,
    RA_PARTIAL,
    RA_ABORTED,
    RA_STALL_DISCARDS,
    RA_STALLS,
    RA_STATUS,
    RA_LOST = 12,
    RA_REORDERED,
    RA_COUNTERS
  } ra_counter_e;

  typedef enum int {
    COUNT_GENERATED,
    COUNT_FRAMES,
    COUNT_ACCEPTED,
    COUNT_COPIES_EXPECTED,
    COUNT_COPIES_DELIVERED,
    COUNT_COPIES_LOST,
    COUNT_COPIES_ABORTED,
    COUNT_BYTES_DELIVERED
  } count_e;

  typedef enum int {
    PKT_REG_ID,
    PKT_REG_CLASS_MAP,
    PKT_REG_SLOT,
    PKT_REG_MC_LOW,
    PKT_REG_MC_HIGH,
    PKT_REG_INJ_TARGET,
    PKT_REG_INJ_INTERVAL,
    PKT_REG_INJ_COUNT,
    PKT_REG_INJ_DONE,
    PKT_REG_INJ_IM_DOUBLE,
    PKT_REG_RA_TIMEOUT,
    PKT_REG_RA_PARTIAL_MAX,
    PKT_REG_RA_STATUS,
    PKT_REG_STALL_SLOTS,
    PKT_REG_TX_ECC_DROPS,
    PKT_REG_TX_SYNC_MARKERS,
    PKT_REG_IB_PKT_DISCARDS,
    PKT_REG_IB_QUEUED_CELLS,
    PKT_REG_IB_OM_DROPS,
    PKT_REG_IN_NO_PATH,
    PKT_REG_OB_CRC_DROPS,
    PKT_REG_CM_MASK,
    PKT_REG_CM_ACTIVE,
    PKT_REG_CM_TRIPPED,
    PKT_REG_DIRECT_MASK,
    PKT_REG_ERR_THRESHOLD,
    PKT_REG_RESTART_CM,
    PKT_REG_RESTART_IM,
    PKT_REG_MODULE_RESET,
    PKT_REG_IM_ACTIVE,
    PKT_REG_INJ_CM_FAIL
  } reg_e;

  // ---------------------------------------------------------------- MODEL
  import "DPI-C" function int pkt_model_check();
  import "DPI-C" function void pkt_init(int seed, int modules, int ports_per_module, int max_bytes);
  import "DPI-C" function void pkt_keep_frames(int keep);
  import "DPI-C" function void pkt_set_traffic(int pattern, int bursty, real load, int tc_mask,
                                               int size_min, int size_max);
  import "DPI-C" function void pkt_set_class_map(int class_map);
  import "DPI-C" function void pkt_mc_set_traffic(real fraction, int group_first, int group_count);
  import "DPI-C" function void pkt_mc_set_map(int group, int low, int high);
  import "DPI-C" function void pkt_frame_either(int id, int class_map, int low, int high);
  import "DPI-C" function int pkt_random(int n);

  import "DPI-C" function void pkt_generate(longint cycle);
  import "DPI-C" function int pkt_send(int src, int dest, int tc, int length, int fault);
  import "DPI-C" function int pkt_send_mcast(int src, int group, int tc, int length);

  import "DPI-C" function int pkt_line_backlog(int port);
  import "DPI-C" function int pkt_source_beat(int port, output bit [127:0] data, output int keep,
                                              output bit last, output int dest, output int tc,
                                              output bit mcast);
  import "DPI-C" function int pkt_source_frame(int port);
  import "DPI-C" function int pkt_ingest(int port);
  import "DPI-C" function int pkt_source_taken(int port, longint cycle);
  import "DPI-C" function int pkt_cut_port(int port);

  import "DPI-C" function void pkt_sink_beat(int port, input bit [127:0] data, int keep, bit last,
                                             int user, longint cycle);
  import "DPI-C" function int pkt_copies_pending();
  import "DPI-C" function int pkt_close_flows();
  import "DPI-C" function void pkt_restart();

  import "DPI-C" function int pkt_errors();
  import "DPI-C" function longint pkt_count(int which);
  import "DPI-C" function longint pkt_drops_expected(int reason);
  import "DPI-C" function longint pkt_port_count(int port, int which);
  import "DPI-C" function int pkt_port_out(int port);
  import "DPI-C" function int pkt_port_lost(int port);
  import "DPI-C" function int pkt_port_aborted(int port);
  import "DPI-C" function int pkt_source_lost(int port);
  import "DPI-C" function real pkt_latency_mean();
  import "DPI-C" function real pkt_latency_max();

  import "DPI-C" function int pkt_seg_cells(int id);
  import "DPI-C" function int pkt_seg_cells_by_beat(int id, int beat);
  import "DPI-C" function void pkt_seg_cell(int id, int index, output bit [1023:0] cell_bits);
  import "DPI-C" function int pkt_packet_class(int id);
  import "DPI-C" function int pkt_frame_outcome(int id, int port);
  import "DPI-C" function int pkt_frame_state(int id);
  import "DPI-C" function void pkt_frame_show(int id);

  import "DPI-C" function void pkt_ra_init(int port, int modules, int max_cells, int rows);
  import "DPI-C" function void pkt_ra_settings(int timeout_units, int partial_max);
  import "DPI-C" function int pkt_ra_desc(int addr, input bit [1023:0] cell_bits, int src, int cls,
                                          int mcast, int error, int bad_read, int seq,
                                          int epoch, longint slot);
  import "DPI-C" function void pkt_ra_sweep(longint slot);
  import "DPI-C" function void pkt_ra_read(int addr, longint slot);
  import "DPI-C" function void pkt_ra_release(int addr);
  import "DPI-C" function void pkt_ra_line_beat(input bit [127:0] data, int keep, bit last,
                                                int user);
  import "DPI-C" function void pkt_ra_stall_tolerant(int tolerant);
  import "DPI-C" function void pkt_ra_count_stall();
  import "DPI-C" function void pkt_ra_stall_flush();
  import "DPI-C" function int pkt_ra_busy();
  import "DPI-C" function int pkt_ra_partial();
  import "DPI-C" function longint pkt_ra_counter(int which);
  import "DPI-C" function int pkt_ra_finish();

  import "DPI-C" function int pkt_crc32(input bit [1087:0] bytes, int count);

  import "DPI-C" function void pkt_regs_config(int ports);
  import "DPI-C" function int pkt_reg(int which, int index);
  import "DPI-C" function int pkt_segmenter_counter(int port, int which);
  import "DPI-C" function int pkt_reassembly_counter(int port, int which);

endpackage
