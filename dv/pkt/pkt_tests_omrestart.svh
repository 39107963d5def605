  // ---------------------------------------------------------------- OM RESTART
  import "DPI-C" function int pkt_om_buffer_reg(int om, int offset);

  localparam int OB_PLACEMENT_DROPS = 'h08;
  localparam int OB_PARITY_ERRORS = 'h14;
  localparam int OB_FREE_ROWS = 'h18;
  localparam int OB_QUEUED_CELLS = 'h1C;
  localparam int OB_XOFF = 'h20;
  localparam int OB_ROWS_ACCOUNTED = 'h24;
  localparam int OB_TX_CELLS = 'h28;
  localparam int IRQ_FATAL_BIT = 1;
  localparam int IRQ_RESTART_DONE_BIT = 7;
  localparam int MODULE_RESET_OM = 16;  // bit of OM 0 in MODULE_RESET
  localparam int RESTART_GROUP_WIDE = 40;  // every port of the OM and one port beyond
  localparam int RESTART_GROUP_SPLIT = 41;  // two ports of the OM and two beyond
  localparam int RESTART_GROUP_OTHER = 42;  // other OMs only
  localparam int RESTART_GROUP_ALL = 43;  // every port of the OM
  localparam int RESTART_HELD_STALL = 400;  // STALL_SLOTS of the held runs
  localparam int RESTART_TIMEOUT = CFG.ob_cells / 8;  // reassembly timeout of the OM's ports, units
  localparam int CELLS_MAX = (MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;

  typedef enum int {
    TIMING_MID,
    TIMING_HELD,
    TIMING_FREE
  } restart_timing_e;

  typedef struct {
    int id;
    longint unsigned map;
    bit mcast;
  } restart_frame_t;

  restart_frame_t restart_frames[$];
  longint unsigned restart_group_map[int];

  // Cycle of the last descriptor taken by a port of the restarted OM. Its ports take what is
  // queued at one descriptor a slot after the write, and a timeout runs from the last of them.
  int described_om = -1;
  longint described;

  always @(posedge clk)
    if (described_om >= 0)
      for (int l = 0; l < N; l++)
        if (dut.desc_valid[described_om * N + l] && dut.desc_ready[described_om * N + l])
          described = cycle;

  task automatic om_buffer_read(int om, int offset, output logic [31:0] value);
    apb_read(24'(pkt_om_buffer_reg(om, offset)), value);
  endtask

  function automatic int restart_send(int source, int dest, int tc, int length);
    int id = pkt_send(source, dest, tc, length, FAULT_NONE);
    restart_frames.push_back('{id: id, map: 64'(1) << dest, mcast: 1'b0});
    return id;
  endfunction

  function automatic int restart_send_mcast(int source, int group, int tc, int length);
    int id = pkt_send_mcast(source, group, tc, length);
    restart_frames.push_back('{id: id, map: restart_group_map[group], mcast: 1'b1});
    return id;
  endfunction

  task automatic restart_group(int group, longint unsigned map);
    write_group(group, map);
    restart_group_map[group] = map;
  endtask

  function automatic longint unsigned om_ports(int om);
    return ((64'(1) << N) - 1) << (om * N);
  endfunction

  function automatic int port_off(int om);
    return (om * N + N + pkt_random(P - N)) % P;
  endfunction

  // Until every frame from index first on is taken at ingress and each of its copies has left
  // or been written off, or nothing has left for the given cycles. A frame not yet taken has
  // no copy pending, so its outcome alone would read as written off.
  task automatic wait_frames(int first, int quiet_limit);
    longint last_delivered = -1;
    int quiet = 0;
    while (quiet < quiet_limit) begin
      bit open = 1'b0;
      for (int f = first; f < restart_frames.size() && !open; f++) begin
        if (pkt_frame_state(restart_frames[f].id) == 0) open = 1'b1;
        for (int p = 0; p < P; p++)
          if (restart_frames[f].map[p] && pkt_frame_outcome(restart_frames[f].id, p) < 0) open = 1'b1;
      end
      if (!open) return;
      repeat (100) @(posedge clk);
      if (pkt_count(COUNT_COPIES_DELIVERED) == last_delivered) quiet += 100;
      else quiet = 0;
      last_delivered = pkt_count(COUNT_COPIES_DELIVERED);
    end
  endtask

  // Segmenter and reassembly counters of every port. The ports of the restarted OM may lose
  // copies, each counted at most once, and the ports of every other OM lose nothing.
  task automatic restart_reconcile(test_result result, int om, bit frozen, longint lost_unicast_cells[P]);
    logic [31:0] value;
    for (int p = 0; p < P; p++) begin
      longint discards = 0;
      longint aborted;
      longint stamp_lost;
      longint packets;
      longint lost = longint'(pkt_port_lost(p));
      bit in_om = p / N == om;

      for (int c = 0; c < SEG_COUNTERS; c++) begin
        apb_read(24'(pkt_segmenter_counter(p, c)), value);
        result.check(longint'(value) == pkt_port_count(p, c), $sformatf(
                     "port %0d segmenter %s reads %0d, model %0d", p, seg_counter_e'(c), value,
                     pkt_port_count(p, c)));
      end

      for (int c = RA_MISSING; c <= RA_STALL_DISCARDS; c++) begin
        longint count;
        read_reassembly(p, ra_counter_e'(c), count);
        if (count != 0) $display("port %0d reassembly %s = %0d", p, ra_counter_e'(c), count);
        if (c != RA_ABORTED) discards += count;
      end
      read_reassembly(p, RA_ABORTED, aborted);
      result.check(aborted == longint'(pkt_port_aborted(p)), $sformatf(
                   "port %0d ABORTED %0d, packets seen with the error bit %0d", p, aborted,
                   pkt_port_aborted(p)));
      read_reassembly(p, RA_PACKETS, packets);
      result.check(packets == longint'(pkt_port_out(p)), $sformatf(
                   "port %0d PACKETS reads %0d, monitor saw %0d", p, packets, pkt_port_out(p)));
      read_reassembly(p, RA_REORDERED, packets);
      result.check(packets == 0, $sformatf("port %0d REORDERED reads %0d", p, packets));
      read_reassembly(p, RA_LOST, stamp_lost);
      if (stamp_lost != 0) $display("port %0d reassembly LOST = %0d", p, stamp_lost);

      if (!in_om) begin
        result.check(lost == 0 && discards == 0 && aborted == 0 && stamp_lost == 0, $sformatf(
                     "port %0d outside OM %0d: %0d copies lost, discards %0d, ABORTED %0d, LOST %0d", p,
                     om, lost, discards, aborted, stamp_lost));
        continue;
      end
      result.check(discards + aborted <= lost, $sformatf(
                   "port %0d counts %0d discards and %0d aborts for %0d copies lost", p, discards,
                   aborted, lost));
      // Cells lost in_om a frozen OM carry their stamps, and a drained OM loses none
      if (frozen)
        result.check(stamp_lost <= lost_unicast_cells[p], $sformatf(
                     "port %0d LOST reads %0d, unicast copies lost there had %0d cells", p, stamp_lost,
                     lost_unicast_cells[p]));
      else result.check(stamp_lost == 0, $sformatf("port %0d LOST reads %0d after a drained restart", p,
                                                   stamp_lost));
    end

    for (int i = 0; i < K; i++) begin
      longint aborts = 0;
      for (int l = 0; l < N; l++) aborts += pkt_port_count(i * N + l, SEG_ABORT_CELLS);
      read_reg(PKT_REG_IB_PKT_DISCARDS, i, value);
      result.check(longint'(value) == aborts, $sformatf("IM %0d PKT_DISCARDS reads %0d, abort cells %0d",
                                                        i, value, aborts));
    end
  endtask

  // ---------------------------------------------------------------- OM RESTART TEST
  // Packets of one to M cells, unicast and multicast, converge on the ports of OM om. With
  // +frozen a pointer parity flip freezes its buffer, and software sees the fatal event in
  // IRQ_STATUS. The OM is then restarted in one of three timings: at once (mid), with one
  // port held by its line card (held), or 100 slots later with every line card ready (free).
  // Without +frozen the same timings run on a normal drain, from the point at which the flip
  // would have been armed.
  //
  // A frozen restart resets the OM without waiting, so reassembly keeps contexts whose rows
  // the reset has freed. A packet from every source in both classes to every port of the OM
  // after the restart replaces each such context, and every one of them must leave whole.
  task automatic test_om_restart(test_result result);
    int om = 2 % K;
    int held = om * N + 1;
    bit frozen = $test$plusargs("frozen");
    restart_timing_e timing = TIMING_MID;
    string text = "mid";
    int sizes[6] = '{64, 113, 224, 337, MAX_BYTES / 2 + 1, MAX_BYTES};
    int burst_end;
    int after_first;
    longint limit;
    longint written;
    longint reset_seen = -1;
    longint done = -1;
    longint placement_before = 0;
    int partial_at_write = 0;
    bit on_line_at_write;
    bit seen;
    logic [31:0] value;
    logic [31:0] first;
    longint lost_unicast_cells[P];
    longint lost_cells = 0;
    longint lost_copies = 0;
    longint om_drops = 0;
    longint om_discards = 0;
    int drain_bound;
    longint drain_cycles;

    void'($value$plusargs("timing=%s", text));
    case (text)
      "held": timing = TIMING_HELD;
      "free": timing = TIMING_FREE;
      default: timing = TIMING_MID;
    endcase
    // timeout and sweep, then up to 2k(M - 1) open cells of a port released at one a slot
    drain_bound = 16 * (RESTART_TIMEOUT + 1) + 128 + 2 * K * (CELLS_MAX - 1) + 64 +
                  (timing == TIMING_HELD ? RESTART_HELD_STALL : 0);
    drain_cycles = longint'(4 * drain_bound);
    if (frozen) $display("OM %0d restart, frozen buffer, timing %s", om, text);
    else $display("OM %0d restart, drained buffer, timing %s", om, text);

    // settings and groups
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    for (int l = 0; l < N; l++) write_reg(PKT_REG_RA_TIMEOUT, om * N + l, 32'(RESTART_TIMEOUT));
    if (timing == TIMING_HELD) write_reg(PKT_REG_STALL_SLOTS, 0, 32'(RESTART_HELD_STALL));
    restart_group(RESTART_GROUP_WIDE, om_ports(om) | (64'(1) << port_off(om)));
    restart_group(RESTART_GROUP_SPLIT, (64'(1) << (om * N)) | (64'(1) << (om * N + N - 1)) |
                  (64'(1) << port_off(om)) | (64'(1) << port_off(om)));
    restart_group(RESTART_GROUP_OTHER, (64'(1) << port_off(om)) | (64'(1) << port_off(om)) |
                  (64'(1) << port_off(om)));
    restart_group(RESTART_GROUP_ALL, om_ports(om));
    if (timing == TIMING_HELD) held_low_ports[held] = 1'b1;

    // burst into the OM, then traffic around it
    for (int round = 0; round < 4; round++)
      for (int p = 0; p < P; p++) begin
        int size = sizes[pkt_random(6)];
        int tc = pkt_random(8);
        if (pkt_random(4) == 0)
          void'(restart_send_mcast(p, pkt_random(2) == 0 ? RESTART_GROUP_WIDE : RESTART_GROUP_SPLIT, tc, size));
        else void'(restart_send(p, om * N + pkt_random(N), tc, size));
      end
    burst_end = restart_frames.size();
    for (int round = 0; round < 2; round++)
      for (int p = 0; p < P; p++)
        if (pkt_random(4) == 0) void'(restart_send_mcast(p, RESTART_GROUP_OTHER, pkt_random(8), 64 + pkt_random(MAX_BYTES - 63)));
        else void'(restart_send(p, port_off(om), pkt_random(8), 64 + pkt_random(MAX_BYTES - 63)));

    // The restart must find no packet of the burst at ingress, so that the IMs hold only
    // whole packets toward the OM.
    limit = cycle + 40000;
    for (int f = 0; f < burst_end; f++)
      while (pkt_frame_state(restart_frames[f].id) == 0 && cycle < limit) @(posedge clk);
    result.check(cycle < limit, "burst not taken at ingress");
    repeat (50) @(posedge clk);

    // trigger
    if (frozen) begin
      apb_write(24'(pkt_reg(PKT_REG_INJ_TARGET, 0)), 32'(pkt_fault_reg(FR_OM_POINTER, om)));
      apb_write(24'(pkt_reg(PKT_REG_INJ_INTERVAL, 0)), 32'd1);
      apb_write(24'(pkt_reg(PKT_REG_INJ_COUNT, 0)), 32'd1);
      limit = cycle + 4 * 2000;
      do fault_read(FR_IRQ_STATUS, 0, value);
      while (!value[IRQ_FATAL_BIT] && cycle < limit);
      result.check(value[IRQ_FATAL_BIT], "no fatal event within 2,000 slots of the pointer flip");
      $display("fatal event seen in IRQ_STATUS at cycle %0d", cycle);
    end
    case (timing)
      TIMING_MID:
        if (!frozen) begin
          limit = cycle + 4 * 500;
          do begin
            for (int l = 0; l < N; l++) begin
              int cells;
              read_partial(om * N + l, cells);
              partial_at_write += cells;
            end
          end while (partial_at_write == 0 && cycle < limit);
        end
      TIMING_HELD: begin
        limit = cycle + 4 * 500;
        while (!m_tvalid[held] && cycle < limit) @(posedge clk);
      end
      TIMING_FREE: repeat (4 * 100) @(posedge clk);
      default: ;
    endcase

    // what software reads before the reset clears it
    if (frozen) begin
      for (int j = 0; j < K; j++) begin
        om_buffer_read(j, OB_PARITY_ERRORS, value);
        result.check(value == (j == om ? 1 : 0), $sformatf("OM %0d PARITY_ERRORS reads %0d", j, value));
        om_buffer_read(j, OB_XOFF, value);
        result.check(value[OB_FROZEN_BIT] == (j == om), $sformatf("OM %0d XOFF reads %03x", j, value));
      end
      om_buffer_read(om, OB_PLACEMENT_DROPS, value);
      placement_before = longint'(value);
      fault_read(FR_FIRST_ERROR, 0, first);
      result.check(first[15] && int'(first[3:0]) == EVENT_FATAL && int'(first[12:11]) == UNIT_OM &&
                   int'(first[10:8]) == om, $sformatf("FIRST_ERROR %08x, expected a fatal event of OM %0d",
                                                      first, om));
      for (int k = 0; k < EVENT_KINDS; k++) begin
        fault_read(FR_EVENTS, k, value);
        result.check(value == (k == EVENT_FATAL ? 1 : 0), $sformatf("EVENTS[%0d] reads %0d", k, value));
      end
    end
    partial_at_write = 0;
    for (int l = 0; l < N; l++) begin
      int cells;
      read_partial(om * N + l, cells);
      partial_at_write += cells;
    end
    $display("cells held by open contexts of OM %0d's ports: %0d", om, partial_at_write);
    if (timing == TIMING_MID)
      result.check(partial_at_write > 0, "no packet mid-reassembly at the ports of the OM");

    // restart
    on_line_at_write = m_tvalid[held] && !m_tready[held];
    // causes seen so far cleared, so that RESTART_DONE belongs to this restart
    fault_read(FR_IRQ_STATUS, 0, value);
    apb_write(24'(pkt_fault_reg(FR_IRQ_STATUS, 0)), value);
    apb_write(24'(pkt_fault_reg(FR_RESTART_OM, 0)), 32'(1) << om);
    written = cycle;
    described = written;
    described_om = om;
    if (timing == TIMING_HELD)
      result.check(on_line_at_write, $sformatf("no packet waiting on the line at port %0d", held));
    for (int p = 0; p < P; p++) void'(restart_send(p, port_off(om), pkt_random(8), 64 + pkt_random(MAX_BYTES - 63)));

    // A port queue holds at most ob_cells copies, so the last descriptor comes by then.
    limit = written + longint'(4 * CFG.ob_cells) + drain_cycles;
    while (reset_seen < 0 && cycle < limit && cycle < described + drain_cycles) begin
      read_reg(PKT_REG_MODULE_RESET, 0, value);
      if (value[MODULE_RESET_OM + om]) reset_seen = cycle;
    end
    while (done < 0 && cycle < limit && cycle < described + drain_cycles) begin
      fault_read(FR_RESTART_OM, 0, value);
      if (!value[om]) done = cycle;
    end
    described_om = -1;
    $display("restart written at cycle %0d, OM in reset by cycle %0d, restart over by cycle %0d", written,
             reset_seen, done);
    $display("last descriptor at the ports of OM %0d in cycle %0d, %0d slots after the write", om,
             described, (described - written) / 4);
    result.check(reset_seen >= 0, $sformatf("OM %0d never seen in its own reset", om));
    result.check(done >= 0, $sformatf(
                 "restart of OM %0d still running %0d slots after the last descriptor at its ports", om,
                 drain_bound));
    // Out of service in slot w + 1, reset at w + 9 at the earliest, over in the second cycle of w + 11
    if (frozen)
      result.check(done >= 0 && done - written <= 4 * 12 + 12, $sformatf(
                   "frozen OM restart over %0d cycles after the write, it must not wait for a drain",
                   done - written));
    wait_bit(PKT_REG_MODULE_RESET, 0, MODULE_RESET_OM + om, 1'b0, 4 * 4, seen);
    result.check(seen, "MODULE_RESET still shows the OM after the restart");
    limit = cycle + 4 * 4;
    do fault_read(FR_OM_ACTIVE, 0, value);
    while (!value[om] && cycle < limit);
    result.check(value[om], $sformatf("OM %0d not back in service, OM_ACTIVE %02x", om, value[7:0]));
    fault_read(FR_IRQ_STATUS, 0, value);
    result.check(value[IRQ_RESTART_DONE_BIT], $sformatf("IRQ_STATUS %02x without RESTART_DONE", value[7:0]));
    om_buffer_read(om, OB_XOFF, value);
    result.check(value[OB_FROZEN_BIT] == 1'b0, $sformatf("OM %0d XOFF reads %03x after its restart", om, value));

    // line card back
    if (timing == TIMING_HELD) begin
      int ended = pkt_port_out(held) + pkt_port_aborted(held);
      longint stalls;
      repeat (4 * 50) @(posedge clk);
      read_reassembly(held, RA_STALLS, stalls);
      // a drained restart waits for the stall declaration, a frozen one is over long before it
      result.check(stalls == (frozen ? 0 : 1), $sformatf("port %0d STALLS reads %0d before the release",
                                                         held, stalls));
      held_low_ports[held] = 1'b0;
      limit = cycle + 4000;
      while (pkt_port_out(held) + pkt_port_aborted(held) == ended && cycle < limit) @(posedge clk);
      result.check(pkt_port_out(held) + pkt_port_aborted(held) > ended, $sformatf(
                   "packet on the line at port %0d through the restart never ended", held));
    end

    // every context of every port of the OM, then multi-cell packets and multicast
    after_first = restart_frames.size();
    for (int p = 0; p < P; p++)
      for (int l = 0; l < N; l++)
        for (int tc = 0; tc < 2; tc++) void'(restart_send(p, om * N + l, tc, 64));
    for (int p = 0; p < P; p++) begin
      for (int l = 0; l < N; l++) void'(restart_send(p, om * N + l, pkt_random(8), sizes[1 + pkt_random(5)]));
      void'(restart_send_mcast(p, RESTART_GROUP_ALL, pkt_random(8), 113 + pkt_random(400)));
    end
    wait_frames(after_first, 4000);
    for (int f = after_first; f < restart_frames.size(); f++)
      for (int p = 0; p < P; p++)
        if (restart_frames[f].map[p])
          result.check(pkt_frame_outcome(restart_frames[f].id, p) == 1, $sformatf(
                       "frame %0d sent after the restart has outcome %0d at port %0d",
                       restart_frames[f].id, pkt_frame_outcome(restart_frames[f].id, p), p));
    drain(2000);
    for (int p = 0; p < P; p++)
      result.check(packet_beats[p] == 0 && !m_tvalid[p], $sformatf(
                   "port %0d left in_om a packet after %0d beats", p, packet_beats[p]));

    // buffers and reassembly empty
    for (int l = 0; l < N; l++) begin
      int cells;
      read_partial(om * N + l, cells);
      result.check(cells == 0, $sformatf("port %0d still holds %0d cells in open contexts", om * N + l, cells));
    end
    for (int j = 0; j < K; j++) begin
      om_buffer_read(j, OB_FREE_ROWS, value);
      result.check(value == 32'(CFG.ob_cells), $sformatf("OM %0d FREE_ROWS reads %0d", j, value));
      om_buffer_read(j, OB_ROWS_ACCOUNTED, value);
      result.check(value == 32'(CFG.ob_cells), $sformatf("OM %0d ROWS_ACCOUNTED reads %0d", j, value));
      om_buffer_read(j, OB_QUEUED_CELLS, value);
      result.check(value == 0, $sformatf("OM %0d QUEUED_CELLS reads %0d", j, value));
      om_buffer_read(j, OB_TX_CELLS, value);
      result.check(value == 0, $sformatf("OM %0d TX_CELLS reads %0d", j, value));
      om_buffer_read(j, OB_PARITY_ERRORS, value);
      result.check(value == 0, $sformatf("OM %0d PARITY_ERRORS reads %0d", j, value));
    end

    // losses
    void'(pkt_close_flows());
    for (int p = 0; p < P; p++) lost_unicast_cells[p] = 0;
    foreach (restart_frames[f]) begin
      bit lost_here = 1'b0;
      for (int p = 0; p < P; p++)
        if (restart_frames[f].map[p] && pkt_frame_outcome(restart_frames[f].id, p) == 0) begin
          lost_here = 1'b1;
          lost_copies++;
          if (!restart_frames[f].mcast) lost_unicast_cells[p] += longint'(pkt_seg_cells(restart_frames[f].id));
          result.check(f < burst_end && p / N == om, $sformatf(
                       "frame %0d lost at port %0d", restart_frames[f].id, p));
        end
      if (lost_here) lost_cells += longint'(pkt_seg_cells(restart_frames[f].id));
    end
    for (int i = 0; i < K; i++) begin
      read_reg(PKT_REG_IB_OM_DROPS, i, value);
      om_drops += longint'(value);
    end
    for (int l = 0; l < N; l++)
      for (int c = RA_MISSING; c <= RA_STALL_DISCARDS; c++) begin
        longint count;
        read_reassembly(om * N + l, ra_counter_e'(c), count);
        om_discards += count;
      end
    begin
      longint unicast_cells = 0;
      for (int p = 0; p < P; p++) unicast_cells += lost_unicast_cells[p];
      $display("lost at OM %0d: %0d copies, %0d cells of lost packets, %0d of them unicast",
               om, lost_copies, lost_cells, unicast_cells);
      $display("OM_DROPS %0d, placement drops before the restart %0d, discards at the ports %0d", om_drops,
               placement_before, om_discards);
      // A discarded or placement-dropped cell belongs to a packet lost at the OM. After a drain,
      // a lost copy that reassembly did not count had every cell discarded in the IMs, and one it
      // counted had at most M cells reach the OM.
      result.check(placement_before + om_drops <= lost_cells, $sformatf(
                   "%0d cells dropped toward OM %0d, lost packets there had %0d", placement_before + om_drops,
                   om, lost_cells));
      result.check(om_drops <= unicast_cells, $sformatf("OM_DROPS %0d, lost unicast copies had %0d cells",
                                                        om_drops, unicast_cells));
      if (frozen) result.check(lost_copies > 0, "the frozen OM lost nothing");
      else result.check(om_drops >= unicast_cells - om_discards * CELLS_MAX, $sformatf(
                        "OM_DROPS %0d, lost unicast copies had %0d cells, %0d discards at the ports", om_drops,
                        unicast_cells, om_discards));
    end
    restart_reconcile(result, om, frozen, lost_unicast_cells);
    result.check(pkt_errors() == 0, $sformatf("%0d scoreboard errors", pkt_errors()));
    result.check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    $display("packets: accepted %0d, copies %0d, delivered %0d, lost %0d, ended with the error bit %0d",
             pkt_count(COUNT_ACCEPTED), pkt_count(COUNT_COPIES_EXPECTED), pkt_count(COUNT_COPIES_DELIVERED),
             pkt_count(COUNT_COPIES_LOST), pkt_count(COUNT_COPIES_ABORTED));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s, %0d checks failed", result.name, result.failures);
  endtask
