package rsf_tb_pkg;

  // ---------------------------------------------------------------- TRAFFIC
  typedef enum int {
    FAULT_NONE,
    FAULT_VERSION,
    FAULT_RESERVED,
    FAULT_RESERVED_HIGH,
    FAULT_CHECK,
    FAULT_DEST,
    FAULT_EARLY_LAST,
    FAULT_NO_LAST,
    FAULT_SWALLOWED
  } fault_e;

  typedef enum int {
    COUNT_GENERATED,
    COUNT_ACCEPTED,
    COUNT_DELIVERED,
    COUNT_LOST,
    COUNT_EXPECTED_DROPS,
    COUNT_WINDOW_OFFERED,
    COUNT_WINDOW_DELIVERED,
    COUNT_DELAY_CELLS
  } count_e;

  typedef enum int {
    DELAY_MEAN,
    DELAY_SHADOW_MEAN,
    DELAY_MIN,
    DELAY_MAX
  } delay_e;

  // Drop reasons as the counters are summed. DROP_LOST is the end-to-end loss
  // after ingress, DROP_HOP the counters that only locate a loss.
  typedef enum int {
    DROP_HEADER,
    DROP_DEST,
    DROP_FRAMING,
    DROP_NO_PATH,
    DROP_LOST,
    DROP_HOP,
    DROP_REASONS
  } drop_e;

  // ---------------------------------------------------------------- MODEL
  import "DPI-C" function int arb_model_check();
  import "DPI-C" function void arb_model_init(int modules, int cms);
  import "DPI-C" function void arb_model_set_mode(int eager, int two_iter);
  import "DPI-C" function void arb_model_set_cm_mask(int cm_mask);
  import "DPI-C" function void arb_model_set_xoff(int om, int class_bits);
  import "DPI-C" function void arb_model_enqueue(int im, int queue_index, int cells);
  import "DPI-C" function void arb_model_credit(int im, int queue_index, int cells);
  import "DPI-C" function void arb_model_slot();
  import "DPI-C" function int arb_model_plan(int im, int field);
  import "DPI-C" function int arb_model_pv(int im, int queue_index);
  import "DPI-C" function int arb_model_lane_commits(int lane);
  import "DPI-C" function int arb_model_both_lane_slots();

  import "DPI-C" function void tb_init(int seed, int modules, int ports_per_module);
  import "DPI-C" function void tb_set_traffic(int pattern, int bursty, real load, int tc_mask);
  import "DPI-C" function void tb_set_class_map(int class_map);
  import "DPI-C" function void tb_set_window(int start_slot, int end_slot);
  import "DPI-C" function void tb_set_recovery(int start_slot, int length, int count);
  import "DPI-C" function int tb_recovery_offered(int window);
  import "DPI-C" function int tb_recovery_delivered(int window, int allowance, int ideal);
  import "DPI-C" function void tb_generate(int slot);
  import "DPI-C" function int tb_send_cell(int src, int dest, int tc, int fault);
  import "DPI-C" function int tb_random(int n);

  import "DPI-C" function int tb_line_backlog(int port);
  import "DPI-C" function int tb_source_beats(int port);
  import "DPI-C" function int tb_source_beat(int port, int beat, output bit [255:0] data,
                                             output bit last);
  import "DPI-C" function void tb_source_done(int port, longint cycle);
  import "DPI-C" function void tb_flush_lines();

  import "DPI-C" function void tb_sink_cell(int port, input bit [1023:0] data, int tuser,
                                            longint first_cycle);
  import "DPI-C" function int tb_close_flows();
  import "DPI-C" function void tb_restart();

  import "DPI-C" function int tb_errors();
  import "DPI-C" function int tb_count(int which);
  import "DPI-C" function int tb_fault_sent(int fault);
  import "DPI-C" function int tb_port_out(int port);
  import "DPI-C" function int tb_port_lost(int port);
  import "DPI-C" function int tb_port_in(int port);
  import "DPI-C" function real tb_delay(int which);
  import "DPI-C" function void tb_clear_delay();

  import "DPI-C" function real tb_class_busy_model(int modules, int ports, int y, int xoff_on, int xoff_off,
                                                   real rate0, real rate1, int class1_queue, int ib_cells,
                                                   int ib_reserve, int ib_shift, int warm, int slots, int seed);

  import "DPI-C" function int tb_link_crc(input bit [63:0] tag, input bit [1023:0] data);

  // ---------------------------------------------------------------- REGISTERS
  import "DPI-C" function void tb_regs_config(int module_count, int ports);
  import "DPI-C" function int tb_reg(int which, int index);
  import "DPI-C" function int tb_drop_counter(int index, output int reason, output int unit);

  typedef enum int {
    REG_ID,
    REG_CTRL,
    REG_CLASS_MAP,
    REG_SLOT,
    REG_CM_MASK,
    REG_DIRECT_MASK,  // index: IM * 8 + OM, word holding that link
    REG_OM_MASK,
    REG_DIRECT_BIT,   // index: IM * 8 + OM, bit of that link in its word
    REG_INGRESS_CELLS,  // index: port
    REG_EGRESS_CELLS,  // index: port
    REG_TX_DIRECT_CELLS,  // index: IM
    REG_TX_CM_CELLS,  // index: IM
    REG_IB_FREE_ROWS,  // index: IM
    REG_IB_QUEUED_CELLS,  // index: IM
    REG_IB_RESERVE,
    REG_IB_SHIFT,
    REG_OB_XOFF_ON,
    REG_OB_XOFF_OFF,
    REG_OB_PORT_XOFF_ON,
    REG_IN_STALL_CYCLES,  // index: port
    REG_IA_LANE0_MATCHES,  // index: IM
    REG_IA_LANE1_MATCHES,  // index: IM
    REG_IA_DECLINED_GRANTS,  // index: IM
    REG_OA_GRANTS,  // index: OM
    REG_OA_CONFIRMS,  // index: OM
    REG_OB_XOFF,  // index: OM
    REG_OB_QUEUED_CELLS,  // index: OM
    REG_OB_PLACEMENT_DROPS,  // index: OM
    REG_EGRESS_LOST,  // index: port
    REG_EGRESS_STALL_DROPS
  } reg_e;

endpackage
