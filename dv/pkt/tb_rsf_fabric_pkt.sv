// Testbench state is updated in order inside each clocked process.
// verilator lint_off BLKSEQ
module tb_rsf_fabric_pkt;
  import rsf_pkg::*;
  import rsf_tb_common_pkg::*;
  import rsf_pkt_tb_pkg::*;

`include "rsf_tb_harness.svh"

  localparam int K = CFG.modules;
  localparam int N = CFG.ports_per_module;
  localparam int P = K * N;
  localparam int DATA_W = 128;
  localparam int KEEP_W = DATA_W / 8;
  localparam int DEST_W = 10;  // output port, or group
  localparam int IN_USER_W = PKT_TUSER_IN_W;
  localparam int OUT_USER_W = PKT_TUSER_OUT_W;
  localparam int MAX_BYTES = pkt_max_bytes(CFG);
  localparam int PAYLOAD_BYTES = 112;
  localparam int CELL_BEATS = 7;  // packet beats a cell carries

  // ---------------------------------------------------------------- DUT
  logic [P-1:0][DATA_W-1:0] s_tdata;
  logic [P-1:0][KEEP_W-1:0] s_tkeep;
  logic [P-1:0][DEST_W-1:0] s_tdest;
  logic [P-1:0][IN_USER_W-1:0] s_tuser;
  logic [P-1:0] s_tvalid;
  logic [P-1:0] s_tlast;
  logic [P-1:0] s_tready;
  logic [P-1:0][DATA_W-1:0] m_tdata;
  logic [P-1:0][KEEP_W-1:0] m_tkeep;
  logic [P-1:0][OUT_USER_W-1:0] m_tuser;
  logic [P-1:0] m_tvalid;
  logic [P-1:0] m_tlast;
  logic [P-1:0] m_tready;
  logic irq;

  rsf_fabric_pkt #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tkeep_i (s_tkeep),
      .s_axis_tdest_i (s_tdest),
      .s_axis_tuser_i (s_tuser),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tready_o(s_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tready_i(m_tready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hf),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------- TESTBENCH STATE
  longint cycle;
  bit traffic_on = 1'b0;
  bit sources_on = 1'b1;
  bit in_reset = 1'b0;  // rst_ni low or its release not yet through
  bit present_in_reset = 1'b0;  // sources drive tvalid while the fabric is in reset
  int ready_percent = 100;
  logic [P-1:0] held_low_ports = '0;
  int monitor_errors = 0;
  longint first_taken[P];  // cycle of the first beat taken after the last reset
  longint reset_released;

  task automatic monitor_error(string what);
    monitor_errors++;
    if (monitor_errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------- INGRESS DRIVERS
  bit src_busy[P];
  int frame_beats[P];  // beats taken of the frame on the wire
  int stop_beat[P];  // hold tvalid low once this many beats of the frame are taken, 0 never
  longint frames_taken;
  longint frames_dropped;

  // Next values are built whole and assigned once, because Verilator keeps only the
  // last of several nonblocking writes to parts of one packed vector.
  logic [P-1:0][DATA_W-1:0] next_tdata;
  logic [P-1:0][KEEP_W-1:0] next_tkeep;
  logic [P-1:0][DEST_W-1:0] next_tdest;
  logic [P-1:0][IN_USER_W-1:0] next_tuser;
  logic [P-1:0] next_tvalid;
  logic [P-1:0] next_tlast;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (traffic_on) pkt_generate(cycle);

    next_tdata = s_tdata;
    next_tkeep = s_tkeep;
    next_tdest = s_tdest;
    next_tuser = s_tuser;
    for (int p = 0; p < P; p++) begin
      bit [DATA_W-1:0] data;
      // verilator lint_off UNUSEDSIGNAL
      int keep;
      int dest;
      int tc;
      // verilator lint_on UNUSEDSIGNAL
      bit last;
      bit mcast;
      int verdict;

      if (in_reset && s_tready[p]) monitor_error($sformatf("port %0d tready high in reset", p));

      if (s_tvalid[p] && s_tready[p] && !in_reset) begin
        verdict = pkt_source_taken(p, cycle);
        if (first_taken[p] < 0) first_taken[p] = cycle;
        frame_beats[p]++;
        if (verdict != -1) begin
          src_busy[p] = 1'b0;
          frame_beats[p] = 0;
          frames_taken++;
          if (verdict < -1) frames_dropped++;
        end
      end

      if (!src_busy[p] && sources_on && (!in_reset || present_in_reset))
        src_busy[p] = pkt_line_backlog(p) > 0;

      next_tvalid[p] = 1'b0;
      next_tlast[p]  = 1'b0;
      if (src_busy[p] && (stop_beat[p] == 0 || frame_beats[p] < stop_beat[p]) &&
          pkt_source_beat(p, data, keep, last, dest, tc, mcast) != 0) begin
        next_tvalid[p] = 1'b1;
        next_tdata[p]  = data;
        next_tkeep[p]  = KEEP_W'(keep);
        next_tlast[p]  = last;
        next_tdest[p]  = DEST_W'(dest);
        next_tuser[p]  = {3'(tc), mcast};
      end
    end
    s_tdata  <= next_tdata;
    s_tkeep  <= next_tkeep;
    s_tdest  <= next_tdest;
    s_tuser  <= next_tuser;
    s_tvalid <= next_tvalid;
    s_tlast  <= next_tlast;
  end

  // ---------------------------------------------------------------- EGRESS MONITORS
  logic [P-1:0] held_valid;
  logic [P-1:0][DATA_W-1:0] held_data;
  logic [P-1:0][KEEP_W-1:0] held_keep;
  logic [P-1:0][OUT_USER_W-1:0] held_user;
  logic [P-1:0] held_last;
  logic [OUT_USER_W-1:0] packet_user[P];
  int packet_beats[P];
  logic [P-1:0] next_tready;

  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      if (in_reset && m_tvalid[p]) monitor_error($sformatf("port %0d m_tvalid high in reset", p));
      if (p == 0 && !in_reset && irq) monitor_error("irq_o high with every cause disabled");

      if (!in_reset && held_valid[p] && (!m_tvalid[p] || m_tdata[p] != held_data[p] ||
          m_tkeep[p] != held_keep[p] || m_tuser[p] != held_user[p] || m_tlast[p] != held_last[p]))
        monitor_error($sformatf("port %0d changed a beat before tready", p));

      if (m_tvalid[p] && m_tready[p] && !in_reset) begin
        if (packet_beats[p] == 0) packet_user[p] = m_tuser[p];
        else if (m_tuser[p][7:0] != packet_user[p][7:0])
          monitor_error($sformatf("port %0d tuser changed inside a packet", p));
        packet_beats[p]++;
        if (packet_beats[p] > MAX_BYTES / KEEP_W)
          monitor_error($sformatf("port %0d packet longer than %0d beats", p, MAX_BYTES / KEEP_W));
        pkt_sink_beat(p, m_tdata[p], int'(m_tkeep[p]), m_tlast[p], int'(m_tuser[p]), cycle);
        if (m_tlast[p]) packet_beats[p] = 0;
      end

      next_tready[p] = !held_low_ports[p] && (ready_percent >= 100 || pkt_random(100) < ready_percent);
    end
    held_valid <= m_tvalid & ~m_tready;
    held_data  <= m_tdata;
    held_keep  <= m_tkeep;
    held_user  <= m_tuser;
    held_last  <= m_tlast;
    m_tready   <= next_tready;
  end

  // ---------------------------------------------------------------- APB MONITOR
  // prdata_o may change only in a cycle with pready_o high, so a read's data stays on the bus
  // until the next access ends. pready_o comes only in an access phase, and pslverr_o only
  // with pready_o.
  logic [31:0] last_prdata;
  bit prdata_known;

  always @(posedge clk) begin
    if (in_reset) prdata_known = 1'b0;
    else begin
      if (prdata_known && prdata != last_prdata && !pready)
        monitor_error($sformatf("prdata_o changed from %08x to %08x without pready_o", last_prdata, prdata));
      if (pready && !(psel && penable)) monitor_error("pready_o high outside an access phase");
      if (pslverr && !pready) monitor_error("pslverr_o high without pready_o");
      last_prdata = prdata;
      prdata_known = 1'b1;
    end
  end

  // ---------------------------------------------------------------- RESET
  // rst_ni falls between edges and rises at a falling edge. The third rising edge after
  // it rises is the first at which a port may take a beat.
  task automatic assert_reset();
    #0.3 rst_n = 1'b0;
    in_reset = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    for (int p = 0; p < P; p++) begin
      src_busy[p] = 1'b0;
      frame_beats[p] = 0;
      packet_beats[p] = 0;
    end
    pkt_restart();
  endtask

  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    reset_released = cycle;
    for (int p = 0; p < P; p++) first_taken[p] = -1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
  endtask

  // ---------------------------------------------------------------- TEST HELPERS
  task automatic set_class_map(logic [7:0] map);
    apb_write(24'(pkt_reg(PKT_REG_CLASS_MAP, 0)), 32'(map));
    pkt_set_class_map(int'(map));
  endtask

  // The group table clears itself for 1,024 cycles after reset and holds an access until it
  // is done, longer than the APB driver waits for pready.
  task automatic write_group(int group, longint unsigned map);
    while (cycle < reset_released + 1040) @(posedge clk);
    apb_write(24'(pkt_reg(PKT_REG_MC_LOW, group)), map[31:0]);
    apb_write(24'(pkt_reg(PKT_REG_MC_HIGH, group)), map[63:32]);
    pkt_mc_set_map(group, int'(map[31:0]), int'(map[63:32]));
  endtask

  function automatic longint unsigned random_map(int fanout);
    longint unsigned map = 0;
    while ($countones(map) < fanout) map |= 64'(1) << pkt_random(P);
    return map;
  endfunction

  task automatic start_traffic(pattern_e pattern, bit bursty, real load, int size_min,
                               int size_max);
    pkt_set_traffic(int'(pattern), int'(bursty), load, 3, size_min, size_max);
    traffic_on = 1'b1;
  endtask

  function automatic longint backlog();
    longint total = 0;
    for (int p = 0; p < P; p++) total += longint'(pkt_line_backlog(p));
    return total;
  endfunction

  // Stop arrivals and wait until every accepted copy has left or been written off, or nothing
  // has left for 5,000 cycles, which no packet of a live flow takes.
  task automatic drain(int quiet_limit = 5000);
    int quiet = 0;
    longint last_delivered = -1;
    traffic_on = 1'b0;
    while (quiet < quiet_limit) begin
      repeat (100) @(posedge clk);
      if (backlog() == 0 && pkt_copies_pending() == 0) break;
      if (pkt_count(COUNT_COPIES_DELIVERED) == last_delivered) quiet += 100;
      else quiet = 0;
      last_delivered = pkt_count(COUNT_COPIES_DELIVERED);
    end
    repeat (200) @(posedge clk);
  endtask

  // Tests that lose cells after their stamp let LOST count them. A copy may then lose every
  // cell and show only in LOST, so each port's discards must stay within its lost copies and
  // every lost copy must have lost a cell counted in LOST.
  typedef enum int {
    LOSS_NONE,
    LOSS_AFTER_STAMP
  } loss_e;
  loss_e loss_mode = LOSS_NONE;
  bit read_restart_discards = 1'b0;  // the segmenter's count of packets cut by an IM restart

  // Segmenter counters of every port against the model, the packet discards of every IM against
  // the abort cells of its ports, and the reassembly discards of every port against the copies
  // the scoreboard found missing there. A multicast packet is discarded, and counted, at each of
  // its egress ports on their own.
  task automatic reconcile_drops(test_result result);
    logic [31:0] value;
    longint im_discards[K];
    for (int i = 0; i < K; i++) im_discards[i] = 0;
    for (int p = 0; p < P; p++) begin
      longint discards = 0;
      longint aborted = 0;
      longint lost = longint'(pkt_port_lost(p));
      longint stamp_lost;
      for (int c = 0; c < SEG_COUNTERS; c++) begin
        apb_read(24'(pkt_segmenter_counter(p, c)), value);
        result.check(longint'(value) == pkt_port_count(p, c), $sformatf(
                     "port %0d segmenter %s reads %0d, model %0d", p, seg_counter_e'(c), value,
                     pkt_port_count(p, c)));
      end
      if (read_restart_discards) begin
        apb_read(24'(pkt_segmenter_counter(p, SEG_RESTART_DISCARDS)), value);
        result.check(longint'(value) == pkt_port_count(p, SEG_RESTART_DISCARDS), $sformatf(
                     "port %0d segmenter RESTART_DISCARDS reads %0d, model %0d", p, value,
                     pkt_port_count(p, SEG_RESTART_DISCARDS)));
      end
      im_discards[p/N] += pkt_port_count(p, SEG_ABORT_CELLS);

      for (int c = RA_MISSING; c <= RA_STALL_DISCARDS; c++) begin
        apb_read(24'(pkt_reassembly_counter(p, c)), value);
        if (value != 0) $display("port %0d reassembly %s = %0d", p, ra_counter_e'(c), value);
        if (c == RA_ABORTED) aborted += longint'(value);
        else discards += longint'(value);
      end
      result.check(aborted == longint'(pkt_port_aborted(p)), $sformatf(
                   "port %0d reassembly ABORTED %0d, packets seen with the error bit %0d", p,
                   aborted, pkt_port_aborted(p)));

      apb_read(24'(pkt_reassembly_counter(p, RA_REORDERED)), value);
      result.check(value == 0, $sformatf("port %0d reassembly REORDERED reads %0d", p, value));
      apb_read(24'(pkt_reassembly_counter(p, RA_LOST)), value);
      stamp_lost = longint'(value);
      if (loss_mode == LOSS_NONE) begin
        result.check(stamp_lost == 0, $sformatf("port %0d reassembly LOST reads %0d", p, value));
        result.check(discards + aborted == lost, $sformatf(
                     "port %0d reassembly discards %0d and aborts %0d, copies missing %0d", p,
                     discards, aborted, lost));
      end else begin
        result.check(discards + aborted <= lost && lost - aborted <= stamp_lost, $sformatf(
                     "port %0d reassembly discards %0d, aborts %0d and LOST %0d, copies missing %0d",
                     p, discards, aborted, stamp_lost, lost));
      end

      apb_read(24'(pkt_reassembly_counter(p, RA_PACKETS)), value);
      result.check(longint'(value) == longint'(pkt_port_out(p)), $sformatf(
                   "port %0d reassembly PACKETS reads %0d, monitor saw %0d", p, value,
                   pkt_port_out(p)));
    end

    // The input buffer frees a packet at its abort cell and counts it once
    for (int i = 0; i < K; i++) begin
      apb_read(24'(pkt_reg(PKT_REG_IB_PKT_DISCARDS, i)), value);
      result.check(longint'(value) == im_discards[i], $sformatf(
                   "IM %0d PKT_DISCARDS reads %0d, abort cells of its ports %0d", i, value,
                   im_discards[i]));
    end
  endtask

  task automatic finish(test_result result, bit expect_clean = 1'b1);
    int missing = pkt_close_flows();
    if (expect_clean) result.check(missing == 0 && pkt_count(COUNT_COPIES_LOST) == 0, $sformatf(
                                   "%0d accepted copies never left", pkt_count(COUNT_COPIES_LOST)));
    reconcile_drops(result);
    result.check(pkt_count(COUNT_ACCEPTED) > 0, "no packet was accepted");
    result.check(pkt_errors() == 0, $sformatf("%0d scoreboard errors", pkt_errors()));
    result.check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    $display("packets: generated %0d, frames %0d, accepted %0d, copies %0d, delivered %0d, lost %0d",
             pkt_count(COUNT_GENERATED), pkt_count(COUNT_FRAMES), pkt_count(COUNT_ACCEPTED),
             pkt_count(COUNT_COPIES_EXPECTED), pkt_count(COUNT_COPIES_DELIVERED),
             pkt_count(COUNT_COPIES_LOST));
    $display("latency from last beat in to first beat out: mean %.1f, max %.0f cycles",
             pkt_latency_mean(), pkt_latency_max());
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s, %0d checks failed", result.name, result.failures);
  endtask

  function automatic pattern_e pattern_from_args();
    string name = "uniform";
    void'($value$plusargs("pattern=%s", name));
    case (name)
      "trans_diagonal": return PATTERN_TRANS_DIAGONAL;
      "bi_diagonal": return PATTERN_BI_DIAGONAL;
      "spread": return PATTERN_SPREAD;
      default: return PATTERN_UNIFORM;
    endcase
  endfunction

  // ---------------------------------------------------------------- TESTS
`include "pkt_tests.svh"
`include "pkt_tests_settings.svh"
`include "pkt_tests_rate.svh"
`include "pkt_tests_omrestart.svh"

  // ---------------------------------------------------------------- MAIN
  initial begin
    string name;
    int seed;
    test_result result;

    read_run_args(name, seed);
    cycle = 0;
    result = new(name);
    pkt_init(seed, K, N, MAX_BYTES);
    pkt_regs_config(N);

    apb_idle();
    s_tvalid = '0;
    s_tlast = '0;
    m_tready = '1;
    held_valid = '0;
    for (int p = 0; p < P; p++) begin
      src_busy[p] = 1'b0;
      frame_beats[p] = 0;
      stop_beat[p] = 0;
      packet_beats[p] = 0;
    end
    @(posedge clk);
    apply_reset(10);
    run_test(name, result);
    $display("simulated %0d cycles", cycle);
    $finish;
  end

  // Watchdog far beyond the longest test
  initial begin
    #(2 * 2000000);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
