  // ---------------------------------------------------------------- MODEL
  task automatic test_model_check(test_result result);
    int failures = pkt_model_check();
    result.check(failures == 0, $sformatf("model self-check: %0d failures", failures));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s", result.name);
  endtask

  // ---------------------------------------------------------------- DIRECTED HELPERS
  localparam int LOSS_BYTES = 1024;  // ten cells, the last of one beat
  localparam int LOSS_CELLS = (LOSS_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;

  task automatic read_reassembly(int port, ra_counter_e which, output longint value);
    logic [31:0] data;
    apb_read(24'(pkt_reassembly_counter(port, int'(which))), data);
    value = longint'(data);
  endtask

  // Cells held by open contexts of a port (STATUS bits 27:16)
  task automatic read_partial(int port, output int cells);
    logic [31:0] data;
    apb_read(24'(pkt_reg(PKT_REG_RA_STATUS, port)), data);
    cells = int'(data) >> 16 & 'hfff;
  endtask

  // One double-bit flip on the next bank row the IM writes, from the next slot on
  task automatic arm_im_double(int im);
    apb_write(24'(pkt_reg(PKT_REG_INJ_TARGET, 0)), 32'(pkt_reg(PKT_REG_INJ_IM_DOUBLE, im)));
    apb_write(24'(pkt_reg(PKT_REG_INJ_INTERVAL, 0)), 32'd1);
    apb_write(24'(pkt_reg(PKT_REG_INJ_COUNT, 0)), 32'd1);
    repeat (12) @(posedge clk);
  endtask

  // Until the frame has left or been written off at the port, or 20,000 cycles
  task automatic wait_outcome(int id, int port);
    for (int waited = 0; waited < 20000; waited += 10) begin
      if (pkt_frame_state(id) == 2) return;
      if (pkt_frame_state(id) == 1 && pkt_frame_outcome(id, port) >= 0) return;
      repeat (10) @(posedge clk);
    end
  endtask

  // ---------------------------------------------------------------- TRAFFIC
  // Random traffic of one pattern, then a drain. Every accepted packet must leave whole and
  // in order on every port of its map.
  task automatic run_traffic(test_result result, pattern_e pattern, bit bursty, real load,
                             int size_min, int size_max, int cycles);
    set_class_map(8'b1010_1010);
    start_traffic(pattern, bursty, load, size_min, size_max);
    repeat (scaled(cycles)) @(posedge clk);
    drain();
    finish(result);
  endtask

  task automatic test_traffic(test_result result);
    real load = 0.9;
    int size_min = 64;
    int size_max = MAX_BYTES;
    int cycles = 40000;
    string text;
    if ($value$plusargs("load=%s", text)) load = text.atoreal();
    void'($value$plusargs("min=%d", size_min));
    void'($value$plusargs("max=%d", size_max));
    void'($value$plusargs("cycles=%d", cycles));
    run_traffic(result, pattern_from_args(), $test$plusargs("bursty"), load, size_min, size_max,
                cycles);
  endtask

  // Line cards take beats at random, and two ports hold tready low for a while.
  task automatic test_backpressure(test_result result);
    set_class_map(8'b1010_1010);
    ready_percent = 40;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.7, 64, 4096);
    repeat (scaled(20000)) @(posedge clk);
    held_low_ports = P'(3) << (P / 2);
    repeat (scaled(10000)) @(posedge clk);
    held_low_ports = '0;
    repeat (scaled(10000)) @(posedge clk);
    ready_percent = 100;
    drain();
    finish(result);
  endtask

  // A line card that stops taking beats for longer than STALL_SLOTS. Its port drops or ends
  // packets with the error bit, and every copy it loses must be counted there.
  task automatic test_stall(test_result result);
    set_class_map(8'b1010_1010);
    apb_write(24'(pkt_reg(PKT_REG_STALL_SLOTS, 0)), 32'd64);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6, 64, MAX_BYTES);
    repeat (scaled(10000)) @(posedge clk);
    held_low_ports = P'(1) << 3;
    repeat (4 * 64 * 6) @(posedge clk);
    held_low_ports = '0;
    repeat (scaled(10000)) @(posedge clk);
    drain();
    void'(pkt_close_flows());
    result.check(pkt_count(COUNT_COPIES_LOST) > 0, "the stall lost nothing");
    finish(result, 1'b0);
  endtask

  task automatic test_multicast(test_result result);
    for (int g = 0; g < 16; g++) write_group(g, random_map(1 + pkt_random(P / 2)));
    pkt_mc_set_traffic(0.3, 0, 16);
    run_traffic(result, PATTERN_UNIFORM, $test$plusargs("bursty"), 0.6, 64, 3000, 30000);
  endtask

  // ---------------------------------------------------------------- INGRESS ERRORS
  // Good packets between frames the ingress must drop: too short, too long, a unicast
  // destination beyond the ports and a broken tkeep. A missing tlast joins two packets into
  // one frame, which passes when it fits the largest packet.
  task automatic test_ingress_errors(test_result result);
    set_class_map(8'b1010_1010);
    for (int round = 0; round < 4; round++)
      for (int p = 0; p < P; p++) begin
        int dest = pkt_random(P);
        void'(pkt_send(p, dest, round % 2, 0, FAULT_NONE));
        void'(pkt_send(p, dest, round % 2, 0, FAULT_SHORT));
        void'(pkt_send(p, dest, round % 2, 64 + pkt_random(1400), FAULT_NONE));
        void'(pkt_send(p, dest, round % 2, 0, FAULT_LONG));
        void'(pkt_send(p, dest, 0, 64 + pkt_random(1400), FAULT_NO_LAST));
        void'(pkt_send(p, (dest + 1) % P, 1, 64 + pkt_random(1400), FAULT_NONE));
        void'(pkt_send(p, dest, 0, 0, FAULT_DEST));
        void'(pkt_send(p, dest, 1, MAX_BYTES, FAULT_NONE));
        void'(pkt_send(p, dest, 0, 64 + pkt_random(MAX_BYTES - 64), FAULT_KEEP));
        void'(pkt_send(p, dest, 0, 64, FAULT_NONE));
      end
    drain();
    result.check(pkt_drops_expected(DROP_SHORT) == 4 * P && pkt_drops_expected(DROP_LONG) >= 4 * P &&
                 pkt_drops_expected(DROP_HEADER) == 4 * P && pkt_drops_expected(DROP_FRAMING) == 4 * P,
                 "model saw every bad frame");
    finish(result);
  endtask

  // ---------------------------------------------------------------- SIZES
  task automatic test_size_min(test_result result);
    run_traffic(result, PATTERN_UNIFORM, 1'b0, 0.9, 64, 64, 20000);
  endtask

  task automatic test_size_max(test_result result);
    run_traffic(result, PATTERN_UNIFORM, 1'b0, 0.9, MAX_BYTES, MAX_BYTES, 60000);
  endtask

  // Sizes around the cell payload, where the last cell holds 1, 111 or 112 bytes.
  task automatic test_size_edges(test_result result);
    int sizes[8] = '{64, 111, 112, 113, 224, 225, MAX_BYTES - 1, MAX_BYTES};
    set_class_map(8'b1010_1010);
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < P; p++)
        for (int s = 0; s < 8; s++) void'(pkt_send(p, pkt_random(P), pkt_random(2), sizes[s], FAULT_NONE));
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- RESET
  // A reset while packets are on the wire at both ends. Nothing is expected of what was
  // inside, and traffic after the reset must be clean.
  task automatic test_reset_traffic(test_result result);
    int busy = 0;
    set_class_map(8'b1010_1010);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8, 64, MAX_BYTES);
    repeat (scaled(15000)) @(posedge clk);
    while (busy == 0) begin
      @(posedge clk);
      for (int p = 0; p < P; p++) busy += int'(src_busy[p]);
    end
    traffic_on = 1'b0;
    apply_reset(7);
    result.check(pkt_count(COUNT_COPIES_DELIVERED) > 0, "nothing left before the reset");
    set_class_map(8'b1010_1010);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8, 64, MAX_BYTES);
    repeat (scaled(20000)) @(posedge clk);
    drain();
    finish(result);
  endtask

  // Packets wait with tvalid high through the reset. They must not be taken before the
  // third rising edge after rst_ni rises, and must then pass whole.
  task automatic test_reset_first_cycle(test_result result);
    longint released;
    traffic_on = 1'b0;
    present_in_reset = 1'b1;
    assert_reset();
    for (int p = 0; p < P; p++) void'(pkt_send(p, (p + 1) % P, 0, 64 + 16 * pkt_random(40), FAULT_NONE));
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    released = cycle;
    for (int p = 0; p < P; p++) first_taken[p] = -1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    present_in_reset = 1'b0;
    repeat (40) @(posedge clk);
    for (int p = 0; p < P; p++)
      result.check(first_taken[p] < 0 || first_taken[p] >= released + 2, $sformatf(
                   "port %0d took its first beat at cycle %0d, rst_ni rose before cycle %0d", p,
                   first_taken[p], released));
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- DESIGN REVIEW CASES
  // Uncorrectable rows in the input buffers under multi-cell packets. A packet that lost a
  // cell must be discarded and counted, never delivered short. The timeout is shortened so
  // that a packet that lost its last cell is discarded before the counters are read. It must
  // still exceed the longest descriptor gap of a packet at its port. That gap lasts at most
  // as long as a full output buffer (2,048 cells in the full build) takes to leave by one
  // port at one descriptor a slot, so 128 units.
  localparam int SHORT_TIMEOUT = 128;

  task automatic test_review_uncorrectable(test_result result);
    logic [31:0] hits;
    int units = SHORT_TIMEOUT;
    void'($value$plusargs("ra_timeout=%d", units));
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) apb_write(24'(pkt_reg(PKT_REG_RA_TIMEOUT, p)), 32'(units));
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.7, 400, MAX_BYTES);
    repeat (scaled(5000)) @(posedge clk);
    for (int i = 0; i < K; i++) begin
      apb_write(24'(pkt_reg(PKT_REG_INJ_TARGET, 0)), 32'(pkt_reg(PKT_REG_INJ_IM_DOUBLE, i)));
      apb_write(24'(pkt_reg(PKT_REG_INJ_INTERVAL, 0)), 32'd40);
      apb_write(24'(pkt_reg(PKT_REG_INJ_COUNT, 0)), 32'd3);
      repeat (4 * 40 * 4) @(posedge clk);
    end
    repeat (scaled(5000)) @(posedge clk);
    drain();
    repeat (4 * (16 * (units + 1) + 128)) @(posedge clk);
    apb_read(24'(pkt_reg(PKT_REG_INJ_DONE, 0)), hits);
    void'(pkt_close_flows());
    result.check(hits == 32'(3 * K), $sformatf("%0d injections made", hits));
    result.check(pkt_count(COUNT_COPIES_LOST) > 0 && pkt_count(COUNT_COPIES_LOST) <= longint'(hits),
                 $sformatf("%0d copies lost to %0d uncorrectable rows", pkt_count(COUNT_COPIES_LOST), hits));
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- PARTIAL PACKETS AT OM 0
  // Cells of packets partly arrived at OM 0, counted from beat 0 of every cell
  // on its input links by source port and class. A packet's last cell clears
  // its context.
  bit partial_watch = 1'b0;
  int partial_beat[K+CFG.cms];
  int partial_context[P][2];
  int partial_cells;
  int partial_most;

  always @(posedge clk) begin
    if (!partial_watch) begin
      partial_beat = '{default: 0};
      partial_context = '{default: '{0, 0}};
      partial_cells = 0;
      partial_most = 0;
    end else begin
      for (int l = 0; l < K + CFG.cms; l++) begin
        rsf_link_beat_t beat;
        rsf_tag_t tag;
        rsf_seg_info_t seg;
        int source;
        beat = dut.u_core.om_link[0][l];
        if (beat.kind != LINK_CELL) begin
          partial_beat[l] = 0;
          continue;
        end
        if (partial_beat[l] == 0) begin
          tag = rsf_tag_t'(beat.side);
          seg = rsf_seg_info_t'(beat.data[111:32]);
          source = int'(tag.src_port);
          if (seg.last) begin
            partial_cells -= partial_context[source][tag.cls];
            partial_context[source][tag.cls] = 0;
          end else begin
            partial_context[source][tag.cls]++;
            partial_cells++;
          end
          if (partial_cells > partial_most) partial_most = partial_cells;
        end
        partial_beat[l] = (partial_beat[l] + 1) % 4;
      end
    end
  end

  // Every port sends maximum-size packets to the ports of OM 0, three rounds at
  // once. The IM links a packet only once it is whole, so the cells of packets
  // partly arrived at OM 0 stay within 2kM, and the open contexts of each port
  // within 2k(M - 1), one packet per IM and class less its last cell. All
  // packets must complete and leave.
  task automatic test_review_interleave(test_result result);
    int cells_max = (MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
    int om_bound = 2 * K * cells_max;
    int port_bound = 2 * K * (cells_max - 1);
    int port_most[N] = '{default: 0};
    int port_over = 0;
    int om_most;
    longint moved = cycle;  // last cycle a copy left
    set_class_map(8'b1010_1010);
    partial_watch = 1'b1;
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < P; p++) void'(pkt_send(p, p % N, round % 2, MAX_BYTES, FAULT_NONE));

    while (cycle < moved + 4000 && !(backlog() == 0 && pkt_count(COUNT_COPIES_DELIVERED) ==
                                      pkt_count(COUNT_COPIES_EXPECTED))) begin
      longint delivered = pkt_count(COUNT_COPIES_DELIVERED);
      for (int l = 0; l < N; l++) begin
        int cells;
        read_partial(l, cells);
        if (cells > port_most[l]) port_most[l] = cells;
        if (cells > port_bound) port_over++;
      end
      if (pkt_count(COUNT_COPIES_DELIVERED) != delivered) moved = cycle;
    end
    om_most = partial_most;
    partial_watch = 1'b0;
    $display("cells of packets partly arrived at OM 0: at most %0d, bound %0d", om_most, om_bound);
    for (int l = 0; l < N; l++)
      $display("port %0d open contexts: at most %0d cells, bound %0d", l, port_most[l], port_bound);
    result.check(om_most > 0, "no partial packet was seen on the links into OM 0");
    result.check(om_most <= om_bound, $sformatf(
                 "OM 0 held %0d cells of packets partly arrived, more than 2kM = %0d", om_most, om_bound));
    result.check(port_over == 0, $sformatf(
                 "%0d reads of an OM 0 port's open contexts above 2k(M - 1) = %0d", port_over, port_bound));
    for (int l = 0; l < N; l++) begin
      longint value;
      read_reassembly(l, RA_PARTIAL, value);
      result.check(value == 0, $sformatf("port %0d PARTIAL_DISCARDS reads %0d", l, value));
    end
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- LOST CELLS
  // A packet of ten cells from one source, alone in the fabric. The source stops at the end
  // of cell `lost` - 1 and the next bank row its IM writes gets a double-bit flip, so cell
  // `lost` is dropped at the transfer stage before its stamp.
  task automatic send_losing_cell(int source, int dest, bit mcast, int tc, int lost, output int id);
    if (lost > 0) stop_beat[source] = CELL_BEATS * lost;
    else arm_im_double(source / N);
    if (mcast) id = pkt_send_mcast(source, dest, tc, LOSS_BYTES);
    else id = pkt_send(source, dest, tc, LOSS_BYTES, FAULT_NONE);
    if (lost == 0) return;

    while (frame_beats[source] < stop_beat[source]) @(posedge clk);
    repeat (100) @(posedge clk);
    arm_im_double(source / N);
    stop_beat[source] = 0;
  endtask

  // The frame's copies at every port of map must reach the given outcome
  task automatic expect_outcome(test_result result, int id, longint unsigned map, int outcome,
                                string what);
    for (int port = 0; port < P; port++)
      if (map[port])
        result.check(pkt_frame_outcome(id, port) == outcome, $sformatf(
                     "%s: frame %0d at port %0d has outcome %0d, expected %0d", what, id, port,
                     pkt_frame_outcome(id, port), outcome));
  endtask

  // Reassembly counters of every port of map, all zero but one
  task automatic expect_discards(test_result result, longint unsigned map, ra_counter_e which,
                                 int count);
    for (int port = 0; port < P; port++)
      if (map[port])
        for (int c = RA_MISSING; c <= RA_STALL_DISCARDS; c++) begin
          longint value;
          longint want = c == int'(which) ? longint'(count) : 0;
          read_reassembly(port, ra_counter_e'(c), value);
          result.check(value == want, $sformatf("port %0d reassembly %s reads %0d, expected %0d",
                                                port, ra_counter_e'(c), value, want));
        end
  endtask

  // The transfer stage counts a dropped multicast cell once per copy
  task automatic expect_ecc_drops(test_result result, int im, int count);
    logic [31:0] value;
    apb_read(24'(pkt_reg(PKT_REG_TX_ECC_DROPS, im)), value);
    result.check(value == 32'(count), $sformatf("IM %0d ECC_DROPS reads %0d, expected %0d", im,
                                                value, count));
  endtask

  // A cell lost in the middle of a unicast and of a multicast packet. Each packet is discarded
  // whole at every port it reaches, and the next packet of the same context leaves clean.
  task automatic test_lost_middle(test_result result);
    int lost_id;
    int next_id;
    int source = 1;
    int dest = P - 2;
    longint unsigned group_map = (64'(1) << 2) | (64'(1) << (N + 1)) | (64'(1) << (P - 1));
    logic [31:0] hits;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    write_group(5, group_map);

    send_losing_cell(source, dest, 1'b0, 0, 4, lost_id);
    next_id = pkt_send(source, dest, 0, 300, FAULT_NONE);
    wait_outcome(next_id, dest);
    expect_outcome(result, lost_id, 64'(1) << dest, 0, "unicast packet that lost cell 4");
    expect_outcome(result, next_id, 64'(1) << dest, 1, "unicast packet after it");
    expect_discards(result, 64'(1) << dest, RA_MISSING, 1);

    send_losing_cell(source, 5, 1'b1, 1, 6, lost_id);
    next_id = pkt_send_mcast(source, 5, 1, 500);
    for (int port = 0; port < P; port++) if (group_map[port]) wait_outcome(next_id, port);
    expect_outcome(result, lost_id, group_map, 0, "multicast packet that lost cell 6");
    expect_outcome(result, next_id, group_map, 1, "multicast packet after it");
    expect_discards(result, group_map, RA_MISSING, 1);

    apb_read(24'(pkt_reg(PKT_REG_INJ_DONE, 0)), hits);
    result.check(hits == 2, $sformatf("%0d injections made, expected 2", hits));
    expect_ecc_drops(result, source / N, 4);
    drain();
    finish(result, 1'b0);
  endtask

  // The last cell of a packet lost. The context stays open until the next packet of the
  // context arrives, which discards it as missing and then leaves clean.
  task automatic test_lost_last(test_result result);
    int lost_id;
    int next_id;
    int source = N + 2;
    int dest = 3;
    longint value;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);

    send_losing_cell(source, dest, 1'b0, 1, LOSS_CELLS - 1, lost_id);
    repeat (400) @(posedge clk);
    read_reassembly(dest, RA_MISSING, value);
    result.check(value == 0, "discarded before the next packet came");
    next_id = pkt_send(source, dest, 1, 200, FAULT_NONE);
    wait_outcome(next_id, dest);
    expect_outcome(result, lost_id, 64'(1) << dest, 0, "packet that lost its last cell");
    expect_outcome(result, next_id, 64'(1) << dest, 1, "packet after it");
    expect_discards(result, 64'(1) << dest, RA_MISSING, 1);

    send_losing_cell(source, dest, 1'b0, 1, 0, lost_id);
    next_id = pkt_send(source, dest, 1, 150, FAULT_NONE);
    wait_outcome(next_id, dest);
    expect_outcome(result, lost_id, 64'(1) << dest, 0, "packet that lost its first cell");
    expect_outcome(result, next_id, 64'(1) << dest, 1, "packet after it");
    expect_discards(result, 64'(1) << dest, RA_MISSING, 2);
    expect_ecc_drops(result, source / N, 2);
    drain();
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- TIMEOUT AND PARTIAL BOUND
  // Cells from one source on the links into OM 0, counted at beat 0, and the cycle of the
  // latest one
  bit arrival_watch = 1'b0;
  int arrival_source;
  int arrival_beat[K+CFG.cms];
  int arrival_cells;
  longint arrival_cycle;

  always @(posedge clk) begin
    if (!arrival_watch) begin
      arrival_beat = '{default: 0};
      arrival_cells = 0;
      arrival_cycle = 0;
    end else begin
      for (int l = 0; l < K + CFG.cms; l++) begin
        rsf_link_beat_t beat;
        rsf_tag_t tag;
        beat = dut.u_core.om_link[0][l];
        if (beat.kind != LINK_CELL) begin
          arrival_beat[l] = 0;
          continue;
        end
        if (arrival_beat[l] == 0) begin
          tag = rsf_tag_t'(beat.side);
          if (int'(tag.src_port) == arrival_source) begin
            arrival_cells++;
            arrival_cycle = cycle;
          end
        end
        arrival_beat[l] = (arrival_beat[l] + 1) % 4;
      end
    end
  end

  // A packet that lost its last cell and has no successor is discarded by the timeout after
  // more than 16 x TIMEOUT slots and within 16 x (TIMEOUT + 1) + 128 slots of its last cell.
  // The IM links the packet only once it is whole, so its cells reach OM 0 after the source
  // resumes. The bounds count from the link slot of the last cell that arrived. The late one
  // adds the two slots to the port queue and one slot for each cell of the packet, because the
  // port takes one descriptor a slot.
  task automatic test_timeout(test_result result);
    int units = 4;
    int early = 16 * units;
    int late = 16 * (units + 1) + 128 + 2 + (LOSS_CELLS - 1);
    int lost_id;
    int next_id;
    int source = 2 * N - 1;
    int dest = 0;
    longint resumed;
    longint value;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    apb_write(24'(pkt_reg(PKT_REG_RA_TIMEOUT, dest)), 32'(units));
    arrival_source = source;
    arrival_watch = 1'b1;

    stop_beat[source] = CELL_BEATS * (LOSS_CELLS - 1);
    lost_id = pkt_send(source, dest, 0, LOSS_BYTES, FAULT_NONE);
    while (frame_beats[source] < stop_beat[source]) @(posedge clk);
    repeat (100) @(posedge clk);
    arm_im_double(source / N);
    stop_beat[source] = 0;
    resumed = cycle;

    while (arrival_cells < LOSS_CELLS - 1 && cycle < resumed + longint'(4 * early)) @(posedge clk);
    result.check(arrival_cells == LOSS_CELLS - 1, $sformatf(
                 "%0d cells of the packet reached OM 0 within %0d slots of the resume, expected %0d",
                 arrival_cells, early, LOSS_CELLS - 1));
    repeat (8) @(posedge clk);
    $display("packet's last cell on a link into OM 0 at cycle %0d, %0d cycles after the resume",
             arrival_cycle, arrival_cycle - resumed);

    while (cycle < arrival_cycle + longint'(4 * early - 12)) @(posedge clk);
    read_reassembly(dest, RA_TIMEOUT, value);
    result.check(value == 0, $sformatf("timed out less than %0d slots after its last cell",
                                       early));
    do read_reassembly(dest, RA_TIMEOUT, value);
    while (value == 0 && cycle < arrival_cycle + longint'(4 * late));
    $display("timed out by %0d slots after its last cell, bound %0d", (cycle - arrival_cycle) / 4,
             late);
    result.check(value == 1, $sformatf("no timeout within %0d slots of its last cell", late));
    result.check(arrival_cells == LOSS_CELLS - 1, $sformatf(
                 "%0d cells of the packet reached OM 0, expected %0d", arrival_cells,
                 LOSS_CELLS - 1));
    arrival_watch = 1'b0;

    next_id = pkt_send(source, dest, 0, 400, FAULT_NONE);
    wait_outcome(next_id, dest);
    expect_outcome(result, lost_id, 64'(1) << dest, 0, "packet that timed out");
    expect_outcome(result, next_id, 64'(1) << dest, 1, "packet after it");
    expect_discards(result, 64'(1) << dest, RA_TIMEOUT, 1);
    expect_ecc_drops(result, source / N, 1);
    drain();
    finish(result, 1'b0);
  endtask

  // PARTIAL_MAX of 5 cells at one port. A packet of six cells completes with its sixth, a
  // packet of seven is discarded at its sixth, and the next packet of the context leaves.
  task automatic test_partial_bound(test_result result);
    int ids[3];
    int source = P - 1;
    int dest = N;
    int cells;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    apb_write(24'(pkt_reg(PKT_REG_RA_PARTIAL_MAX, dest)), 32'd5);

    ids[0] = pkt_send(source, dest, 0, 6 * PAYLOAD_BYTES, FAULT_NONE);
    wait_outcome(ids[0], dest);
    ids[1] = pkt_send(source, dest, 0, 6 * PAYLOAD_BYTES + 1, FAULT_NONE);
    ids[2] = pkt_send(source, dest, 0, 2 * PAYLOAD_BYTES, FAULT_NONE);
    wait_outcome(ids[2], dest);
    expect_outcome(result, ids[0], 64'(1) << dest, 1, "six cells with the bound at five");
    expect_outcome(result, ids[1], 64'(1) << dest, 0, "seven cells with the bound at five");
    expect_outcome(result, ids[2], 64'(1) << dest, 1, "packet after it");
    expect_discards(result, 64'(1) << dest, RA_PARTIAL, 1);
    read_partial(dest, cells);
    result.check(cells == 0, $sformatf("%0d cells still held by open contexts", cells));
    drain();
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- FAULT MANAGER HELPERS
  localparam int CMS = CFG.cms;
  localparam longint AGE_SLOTS = 1024;  // age period of the sync markers

  function automatic logic [31:0] cms_built();
    return 32'((1 << CMS) - 1);
  endfunction

  task automatic read_reg(reg_e which, int index, output logic [31:0] value);
    apb_read(24'(pkt_reg(which, index)), value);
  endtask

  task automatic write_reg(reg_e which, int index, logic [31:0] value);
    apb_write(24'(pkt_reg(which, index)), value);
  endtask

  // Until a bit of a register reads want, or for at most the given cycles
  task automatic wait_bit(reg_e which, int index, int unsigned bit_index, bit want, int cycles,
                          output bit seen);
    logic [31:0] value;
    longint limit = cycle + longint'(cycles);
    seen = 1'b0;
    while (!seen && cycle < limit) begin
      read_reg(which, index, value);
      seen = value[bit_index] == want;
    end
  endtask

  // One single-cell packet on every flow (source, output port, class), so that every stamp
  // context at the egress is set before a loss and every gap after it is counted
  task automatic prime_flows();
    for (int p = 0; p < P; p++)
      for (int q = 0; q < P; q++) for (int tc = 0; tc < 2; tc++) void'(pkt_send(p, q, tc, 64, FAULT_NONE));
    drain();
  endtask

  // Cells dropped by the OMs on the links of one CM, and on every other link
  task automatic link_crc_drops(int cm, output longint on_cm, output longint elsewhere);
    logic [31:0] value;
    on_cm = 0;
    elsewhere = 0;
    for (int om = 0; om < K; om++)
      for (int l = 0; l < K + CMS; l++) begin
        read_reg(PKT_REG_OB_CRC_DROPS, om * 16 + l, value);
        if (l == K + cm) on_cm += longint'(value);
        else elsewhere += longint'(value);
      end
  endtask

  task automatic stamp_lost_total(output longint total);
    total = 0;
    for (int p = 0; p < P; p++) begin
      longint value;
      read_reassembly(p, RA_LOST, value);
      total += value;
    end
  endtask

  // ---------------------------------------------------------------- CM OUT OF SERVICE
  // A CM restarted, then taken out by its mask, under multi-cell packets. The cells already
  // bound to it still cross, so every packet in flight must leave whole.
  task automatic test_cm_restart(test_result result);
    int cm = CMS / 2;
    bit seen;
    set_class_map(8'b1010_1010);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8, 64, MAX_BYTES);
    repeat (scaled(8000)) @(posedge clk);

    write_reg(PKT_REG_RESTART_CM, 0, 32'(1) << cm);
    wait_bit(PKT_REG_CM_ACTIVE, 0, cm, 1'b0, 4 * 8, seen);
    result.check(seen, $sformatf("CM %0d still in service after its restart began", cm));
    wait_bit(PKT_REG_RESTART_CM, 0, cm, 1'b0, 4 * 64, seen);
    result.check(seen, $sformatf("restart of CM %0d still running after 64 slots", cm));
    wait_bit(PKT_REG_CM_ACTIVE, 0, cm, 1'b1, 4 * 16, seen);
    result.check(seen, $sformatf("CM %0d not back in service after its restart", cm));
    repeat (scaled(6000)) @(posedge clk);

    write_reg(PKT_REG_CM_MASK, 0, cms_built() & ~(32'(1) << cm));
    repeat (4 * 200) @(posedge clk);
    write_reg(PKT_REG_CM_MASK, 0, cms_built());
    repeat (scaled(6000)) @(posedge clk);
    drain();
    finish(result);
  endtask

  // A CM fails under multi-cell packets and trips out of service. Every cell it loses has its
  // stamp, so the LOST counts of the ports, trailing losses included through the sync markers
  // sent when it left, add up to the cells the OMs dropped on its links. Every packet that lost
  // a cell is discarded and counted at each port, or lost whole and seen only in LOST. The
  // timeout is shortened as in review_uncorrectable.
  task automatic test_cm_fail(test_result result);
    int cm = CMS / 2;
    int units = SHORT_TIMEOUT;
    bit seen;
    longint on_cm;
    longint elsewhere;
    longint stamp_lost;
    logic [31:0] value;
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) apb_write(24'(pkt_reg(PKT_REG_RA_TIMEOUT, p)), 32'(units));
    prime_flows();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8, 64, MAX_BYTES);
    repeat (scaled(6000)) @(posedge clk);

    write_reg(PKT_REG_INJ_CM_FAIL, 0, 32'(1) << cm);
    wait_bit(PKT_REG_CM_ACTIVE, 0, cm, 1'b0, 4 * 64, seen);
    write_reg(PKT_REG_INJ_CM_FAIL, 0, 0);
    result.check(seen, $sformatf("CM %0d still in service 64 slots after it failed", cm));
    read_reg(PKT_REG_CM_TRIPPED, 0, value);
    result.check(value[cm], $sformatf("CM_TRIPPED %02x lacks CM %0d", value[7:0], cm));
    repeat (scaled(4000)) @(posedge clk);

    write_reg(PKT_REG_CM_TRIPPED, 0, 32'(1) << cm);
    write_reg(PKT_REG_CM_MASK, 0, cms_built());
    repeat (scaled(4000)) @(posedge clk);
    drain();
    repeat (4 * (16 * (units + 1) + 128)) @(posedge clk);

    link_crc_drops(cm, on_cm, elsewhere);
    stamp_lost_total(stamp_lost);
    void'(pkt_close_flows());
    $display("CM %0d failure: %0d cells dropped on its links, %0d elsewhere, LOST %0d, copies lost %0d",
             cm, on_cm, elsewhere, stamp_lost, pkt_count(COUNT_COPIES_LOST));
    result.check(on_cm > 0, $sformatf("no cell was dropped on the links of CM %0d", cm));
    result.check(elsewhere == 0, $sformatf("%0d cells dropped on links of other CMs or direct links",
                                           elsewhere));
    result.check(stamp_lost == on_cm, $sformatf(
                 "LOST adds up to %0d over the ports, the OMs dropped %0d cells on the links of CM %0d",
                 stamp_lost, on_cm, cm));
    result.check(pkt_count(COUNT_COPIES_LOST) > 0, "no packet lost a cell");
    loss_mode = LOSS_AFTER_STAMP;
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- AGE MARKER
  // One flow loses its last cell inside a CM that stays in service: its direct link is out of
  // service and every CM fails for a few slots, with ERR_THRESHOLD at 0 so that nothing trips.
  // No later cell of the flow comes, so only the marker owed after a whole age period without
  // a CM cell can count the loss. It must come at least 1,024 slots after the cell and within
  // 2 x 1,024 slots and a few more for the marker's own trip.
  task automatic test_age_marker(test_result result);
    int source = N + 1;
    int dest = 2;
    int im = source / N;
    int om = dest / N;
    int first_id;
    int lost_id;
    int next_id;
    longint window_start;
    longint window_end;
    longint counted = -1;
    longint value;
    longint on_cm = 0;
    longint elsewhere = 0;
    logic [31:0] direct;
    logic [31:0] link_bit = 32'(1) << ((im % 4) * 8 + om);
    logic [31:0] reg_value;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    write_reg(PKT_REG_ERR_THRESHOLD, 0, 0);

    first_id = pkt_send(source, dest, 0, 3 * PAYLOAD_BYTES, FAULT_NONE);
    wait_outcome(first_id, dest);
    expect_outcome(result, first_id, 64'(1) << dest, 1, "packet ahead of the loss");

    read_reg(PKT_REG_DIRECT_MASK, im, direct);
    write_reg(PKT_REG_DIRECT_MASK, im, direct & ~link_bit);
    write_reg(PKT_REG_INJ_CM_FAIL, 0, cms_built());
    repeat (8) @(posedge clk);
    window_start = cycle;
    lost_id = pkt_send(source, dest, 0, 64, FAULT_NONE);
    while (pkt_frame_state(lost_id) == 0) @(posedge clk);
    repeat (4 * 40) @(posedge clk);
    write_reg(PKT_REG_INJ_CM_FAIL, 0, 0);
    write_reg(PKT_REG_DIRECT_MASK, im, direct);
    window_end = cycle;

    read_reg(PKT_REG_CM_ACTIVE, 0, reg_value);
    result.check(reg_value == cms_built(), $sformatf("CM_ACTIVE %02x, a CM left service", reg_value[7:0]));
    read_reg(PKT_REG_CM_TRIPPED, 0, reg_value);
    result.check(reg_value == 0, $sformatf("CM_TRIPPED %02x with ERR_THRESHOLD 0", reg_value[7:0]));
    for (int c = 0; c < CMS; c++) begin
      longint drops;
      longint others;
      link_crc_drops(c, drops, others);
      on_cm += drops;
      if (c == 0) elsewhere = drops + others;
    end
    elsewhere -= on_cm;
    result.check(on_cm == 1 && elsewhere == 0, $sformatf(
                 "%0d cells dropped on CM links and %0d on direct links, expected the flow's last cell",
                 on_cm, elsewhere));

    while (cycle < window_start + 4 * (AGE_SLOTS - 24)) begin
      read_reassembly(dest, RA_LOST, value);
      if (value != 0 && counted < 0) counted = cycle;
      repeat (4 * 50) @(posedge clk);
    end
    result.check(counted < 0, $sformatf("loss counted %0d slots after the cell went, before an age period",
                                        (counted - window_start) / 4));
    while (counted < 0 && cycle < window_end + 4 * (2 * AGE_SLOTS + 64)) begin
      read_reassembly(dest, RA_LOST, value);
      if (value != 0) counted = cycle;
      else repeat (4 * 8) @(posedge clk);
    end
    if (counted >= 0)
      $display("trailing loss counted %0d slots after the cell went (window of %0d slots)",
               (counted - window_start) / 4, (window_end - window_start) / 4);
    result.check(counted >= 0 && value == 1, $sformatf(
                 "LOST of port %0d reads %0d %0d slots after the loss, expected 1 through an age marker",
                 dest, value, (cycle - window_end) / 4));
    read_reg(PKT_REG_TX_SYNC_MARKERS, im, reg_value);
    result.check(reg_value != 0, $sformatf("IM %0d sent no sync marker", im));

    next_id = pkt_send(source, dest, 0, 200, FAULT_NONE);
    wait_outcome(next_id, dest);
    expect_outcome(result, lost_id, 64'(1) << dest, 0, "packet whose only cell was lost");
    expect_outcome(result, next_id, 64'(1) << dest, 1, "packet after it");
    expect_discards(result, 64'(1) << dest, RA_MISSING, 0);
    loss_mode = LOSS_AFTER_STAMP;
    drain();
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- IM RESTART
  // Every port of IM 1 has a packet open in the hold store, four of its ten cells in, when the
  // IM restarts. Those packets are cut and counted once at their segmenters, the restarted IM
  // sees none of their later beats, and the next packet of every port leaves. Packets of the
  // other IMs cross the restart untouched.
  task automatic test_im_restart(test_result result);
    int im = 1;
    int drain_slots = CFG.ib_cells + CFG.ib_cells / 8;
    int ids[N];
    int next_ids[N];
    int dests[N];
    bit seen;
    logic [31:0] value;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    for (int round = 0; round < 4; round++)
      for (int p = 0; p < P; p++)
        if (p / N != im)
          void'(pkt_send(p, pkt_random(P), pkt_random(2), 64 + pkt_random(MAX_BYTES - 63), FAULT_NONE));

    for (int l = 0; l < N; l++) begin
      int p = im * N + l;
      dests[l] = (p + N) % P;
      stop_beat[p] = CELL_BEATS * 4;
      ids[l] = pkt_send(p, dests[l], l % 2, LOSS_BYTES, FAULT_NONE);
    end
    for (int l = 0; l < N; l++) while (frame_beats[im*N+l] < stop_beat[im*N+l]) @(posedge clk);
    repeat (200) @(posedge clk);
    read_reg(PKT_REG_IB_QUEUED_CELLS, im, value);
    result.check(value == 32'(4 * N), $sformatf("IM %0d holds %0d cells, expected %0d of open packets",
                                                im, value, 4 * N));

    write_reg(PKT_REG_RESTART_IM, 0, 32'(1) << im);
    for (int l = 0; l < N; l++)
      result.check(pkt_cut_port(im * N + l) == 1, $sformatf("no packet on the wire at port %0d", im * N + l));
    wait_bit(PKT_REG_RESTART_IM, 0, im, 1'b0, 4 * (drain_slots + 64), seen);
    result.check(seen, $sformatf("restart of IM %0d still running after %0d slots", im, drain_slots + 64));
    wait_bit(PKT_REG_IM_ACTIVE, 0, im, 1'b1, 4 * 16, seen);
    result.check(seen, $sformatf("IM %0d not back in service after its restart", im));

    for (int l = 0; l < N; l++) begin
      stop_beat[im*N+l] = 0;
      next_ids[l] = pkt_send(im * N + l, dests[l], l % 2, 300, FAULT_NONE);
    end
    for (int l = 0; l < N; l++) wait_outcome(next_ids[l], dests[l]);
    for (int l = 0; l < N; l++) begin
      result.check(pkt_frame_state(ids[l]) == 2, $sformatf("packet of port %0d not cut by the restart",
                                                          im * N + l));
      expect_outcome(result, next_ids[l], 64'(1) << dests[l], 1, "packet after the restart");
    end
    read_restart_discards = 1'b1;
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- TIMEOUT WITH LATE CELLS
  // A class 1 packet of the largest size to one port, and 840 single-cell class 0 packets from
  // four sources that reach the port when about half of it is described. The strict class
  // priority of the descriptors then holds its other cells back for about 840 slots, between
  // the latest timeout (16 x 33 + 128 slots at 32 units) and the earliest slot in which the
  // dropping context can go idle (2 x 16 x 32 slots). The packet is discarded once, as a
  // timeout, and its late cells are released without a count.
  task automatic test_timeout_late(test_result result);
    int units = 32;
    int dest = 1;
    int source = 2 * N + 1;
    int flood[4] = '{N + 2, N + 3, 3 * N, 3 * N + 2};
    int cells = (MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES;
    int beats = MAX_BYTES / KEEP_W;
    int flood_cells = 840;
    int late_id;
    longint timeouts;
    longint missing;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    apb_write(24'(pkt_reg(PKT_REG_RA_TIMEOUT, dest)), 32'(units));

    late_id = pkt_send(source, dest, 1, MAX_BYTES, FAULT_NONE);
    repeat (beats + 2 * cells - 4) @(posedge clk);
    for (int k = 0; k < flood_cells / 4; k++)
      for (int f = 0; f < 4; f++) void'(pkt_send(flood[f], dest, 0, 64, FAULT_NONE));
    drain();

    read_reassembly(dest, RA_TIMEOUT, timeouts);
    read_reassembly(dest, RA_MISSING, missing);
    $display("port %0d: TIMEOUT_DISCARDS %0d, MISSING_DISCARDS %0d", dest, timeouts, missing);
    result.check(timeouts == 1, $sformatf("TIMEOUT_DISCARDS reads %0d, expected the class 1 packet once",
                                          timeouts));
    result.check(missing == 0, $sformatf("MISSING_DISCARDS reads %0d, the late cells counted again",
                                         missing));
    void'(pkt_close_flows());
    expect_outcome(result, late_id, 64'(1) << dest, 0, "class 1 packet held back past its timeout");
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- REGISTER AREA
  task automatic area_access(test_result result, logic [23:0] addr, bit want_error, string what);
    logic [31:0] value;
    bit error;
    apb_access(1'b0, addr, 32'h0, value, error);
    result.check(error == want_error, $sformatf("%s, read of %06x: pslverr %0d, expected %0d", what, addr, error,
                                                want_error));
    if (error) result.check(value == 0, $sformatf("%s, read of %06x returned %08x with pslverr", what, addr, value));
  endtask

  // Addresses of the packet area outside the build end with pslverr, and the next access is normal.
  task automatic test_reg_area_errors(test_result result);
    logic [23:0] timeout = 24'(pkt_reg(PKT_REG_RA_TIMEOUT, 0));
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) void'(pkt_send(p, (p * 5 + 1) % P, p % 2, 64 + pkt_random(512), FAULT_NONE));

    area_access(result, timeout, 1'b0, "reassembly TIMEOUT of port 0");
    if (K < 16) begin
      area_access(result, timeout | 24'(K << 16), 1'b1, $sformatf("module %0d beyond the build", K));
      area_access(result, timeout, 1'b0, "reassembly TIMEOUT of port 0");
    end
    area_access(result, {timeout[23:16], 4'd2, timeout[11:0]}, 1'b1, "unit 2");
    area_access(result, timeout, 1'b0, "reassembly TIMEOUT of port 0");
    if (N < 8) begin
      area_access(result, {timeout[23:11], 3'(N), timeout[7:0]}, 1'b1, $sformatf("local port %0d beyond the build", N));
      area_access(result, timeout, 1'b0, "reassembly TIMEOUT of port 0");
    end
    area_access(result, timeout + 24'h2, 1'b1, "unaligned address");
    area_access(result, timeout, 1'b0, "reassembly TIMEOUT of port 0");

    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- FIRST BEAT OF A CELL
  import "DPI-C" function int pkt_send_exact(int src, int dest, int tc, int length, int keep_beat);

  // Back-to-back frames on every port that end or are dropped on the first beat of a cell:
  // one-beat frames (short, broken tkeep, bad destination), frames dropped on their first
  // beat, and frames broken on the first beat of their second cell, which send cell 0 and an
  // abort cell. Good packets in between must leave whole and numbered on.
  task automatic test_seg_first_beat(test_result result);
    int rounds = 3;
    longint want[DROP_REASONS];
    longint aborts = 0;
    set_class_map(8'b1010_1010);
    for (int r = 0; r < DROP_REASONS; r++) want[r] = 0;
    for (int round = 0; round < rounds; round++)
      for (int p = 0; p < P; p++) begin
        int dest = pkt_random(P);
        int bad_dest = P + pkt_random(1024 - P);
        int tc = pkt_random(8);
        void'(pkt_send_exact(p, dest, tc, 16, 0));
        void'(pkt_send_exact(p, dest, tc, 64, 0));
        void'(pkt_send_exact(p, dest, tc, 16, 1));
        void'(pkt_send_exact(p, dest, tc, 1 + pkt_random(15), 0));
        void'(pkt_send_exact(p, bad_dest, tc, 16, 0));
        void'(pkt_send_exact(p, dest, tc, 113, 0));
        void'(pkt_send_exact(p, dest, tc, 65 + pkt_random(400), 1));
        void'(pkt_send_exact(p, bad_dest, tc, 64 + pkt_random(400), 0));
        void'(pkt_send_exact(p, dest, tc, 113 + pkt_random(16), 8));
        void'(pkt_send_exact(p, dest, tc, 129 + pkt_random(600), 8));
        void'(pkt_send_exact(p, dest, tc, 64 + pkt_random(MAX_BYTES - 63), 0));
        want[DROP_SHORT] += 2;
        want[DROP_HEADER] += 2;
        want[DROP_FRAMING] += 4;
        aborts += 2;
      end
    drain();

    for (int r = 0; r < DROP_REASONS; r++)
      result.check(pkt_drops_expected(r) == want[r], $sformatf("model drops %s: %0d, sent %0d", drop_e'(r),
                                                              pkt_drops_expected(r), want[r]));
    begin
      longint model_aborts = 0;
      for (int p = 0; p < P; p++) model_aborts += pkt_port_count(p, SEG_ABORT_CELLS);
      result.check(model_aborts == aborts, $sformatf("model abort cells %0d, sent %0d", model_aborts, aborts));
    end
    result.check(pkt_count(COUNT_ACCEPTED) == longint'(3 * rounds * P), $sformatf(
                 "%0d packets accepted, expected %0d", pkt_count(COUNT_ACCEPTED), 3 * rounds * P));
    finish(result);
  endtask

  // ---------------------------------------------------------------- DESCRIPTOR HEAD PARITY
  import "DPI-C" function int pkt_fault_reg(int which, int index);

  // Shared with rsf_pkt_regs.c
  typedef enum int {
    FR_OM_POINTER,
    FR_OB_PARITY_ERRORS,
    FR_OB_XOFF,
    FR_FIRST_ERROR,
    FR_LOG_COUNT,
    FR_LOG,
    FR_EVENTS,
    FR_IRQ_STATUS,
    FR_RESTART_OM,
    FR_OM_ACTIVE
  } fault_reg_e;

  localparam int OB_FROZEN_BIT = 8;
  localparam int EVENT_FATAL = 3;
  localparam int EVENT_KINDS = 5;
  localparam int UNIT_OM = 1;
  localparam logic [7:0] IRQ_FATAL_CAPTURE = 8'h06;

  task automatic fault_read(fault_reg_e which, int index, output logic [31:0] value);
    apb_read(24'(pkt_fault_reg(int'(which), index)), value);
  endtask

  // A pointer parity flip on the queue entry of the first cell an OM writes. The descriptor
  // step finds it when it dequeues that head: the buffer freezes, counts one parity error and
  // raises a fatal event, and the cell is lost without a count of its own. An OM restart
  // brings the OM back.
  task automatic test_desc_head_parity(test_result result);
    int om = 1 % K;
    int source = ((om + 1) % K) * N;
    int dest = om * N + N - 1;
    logic [31:0] value;
    logic [31:0] first;
    bit seen;
    set_class_map(8'b1010_1010);

    apb_write(24'(pkt_reg(PKT_REG_INJ_TARGET, 0)), 32'(pkt_fault_reg(FR_OM_POINTER, om)));
    apb_write(24'(pkt_reg(PKT_REG_INJ_INTERVAL, 0)), 32'd1);
    apb_write(24'(pkt_reg(PKT_REG_INJ_COUNT, 0)), 32'd1);
    repeat (12) @(posedge clk);
    void'(pkt_send(source, dest, 0, 64, FAULT_NONE));
    repeat (2000) @(posedge clk);

    // freeze, parity count and fatal event
    apb_read(24'(pkt_reg(PKT_REG_INJ_DONE, 0)), value);
    result.check(value == 1, $sformatf("INJ_DONE reads %0d, expected 1", value));
    for (int j = 0; j < K; j++) begin
      fault_read(FR_OB_PARITY_ERRORS, j, value);
      result.check(value == (j == om ? 1 : 0), $sformatf("OM %0d PARITY_ERRORS reads %0d", j, value));
      fault_read(FR_OB_XOFF, j, value);
      result.check(value[OB_FROZEN_BIT] == (j == om), $sformatf("OM %0d XOFF reads %03x", j, value));
    end
    fault_read(FR_FIRST_ERROR, 0, first);
    result.check(first[15] && int'(first[3:0]) == EVENT_FATAL && int'(first[12:11]) == UNIT_OM &&
                 int'(first[10:8]) == om, $sformatf("FIRST_ERROR %08x, expected a fatal event of OM %0d",
                                                    first, om));
    fault_read(FR_LOG_COUNT, 0, value);
    result.check(value == 1, $sformatf("LOG_COUNT reads %0d, expected 1", value));
    fault_read(FR_LOG, 0, value);
    result.check(value == first, $sformatf("LOG[0] %08x, FIRST_ERROR %08x", value, first));
    for (int k = 0; k < EVENT_KINDS; k++) begin
      fault_read(FR_EVENTS, k, value);
      result.check(value == (k == EVENT_FATAL ? 1 : 0), $sformatf("EVENTS[%0d] reads %0d", k, value));
    end
    fault_read(FR_IRQ_STATUS, 0, value);
    result.check(value[7:0] == IRQ_FATAL_CAPTURE, $sformatf("IRQ_STATUS %02x, expected %02x", value[7:0],
                                                            IRQ_FATAL_CAPTURE));

    // the cell never reaches reassembly
    result.check(pkt_port_out(dest) == 0, $sformatf("port %0d sent %0d packets", dest, pkt_port_out(dest)));
    for (int c = RA_PACKETS; c <= RA_STALLS; c++) begin
      longint count;
      read_reassembly(dest, ra_counter_e'(c), count);
      result.check(count == 0, $sformatf("port %0d reassembly %s reads %0d", dest, ra_counter_e'(c), count));
    end

    // the other OMs go on
    for (int p = 0; p < P; p++) begin
      int other = (om + 1 + pkt_random(K - 1)) % K;
      void'(pkt_send(p, other * N + pkt_random(N), pkt_random(8), 64 + pkt_random(MAX_BYTES - 63), FAULT_NONE));
    end
    drain(1000);
    result.check(pkt_count(COUNT_COPIES_DELIVERED) == longint'(P), $sformatf(
                 "%0d packets delivered around the frozen OM, expected %0d", pkt_count(COUNT_COPIES_DELIVERED), P));

    // restart
    apb_write(24'(pkt_fault_reg(FR_RESTART_OM, 0)), 32'(1) << om);
    for (int t = 0; t < 64; t++) begin
      fault_read(FR_RESTART_OM, 0, value);
      if (value[om] == 1'b0) break;
      repeat (16) @(posedge clk);
    end
    result.check(value[om] == 1'b0, $sformatf("restart of OM %0d still running", om));
    repeat (40) @(posedge clk);
    fault_read(FR_OM_ACTIVE, 0, value);
    result.check(value[om] == 1'b1, $sformatf("OM %0d not back in service, OM_ACTIVE %02x", om, value));
    fault_read(FR_OB_XOFF, om, value);
    result.check(value[OB_FROZEN_BIT] == 1'b0, $sformatf("OM %0d XOFF reads %03x after its restart", om, value));
    for (int p = 0; p < P; p++)
      void'(pkt_send(p, om * N + pkt_random(N), pkt_random(8), 64 + pkt_random(MAX_BYTES - 63), FAULT_NONE));
    drain(1000);
    result.check(pkt_count(COUNT_COPIES_DELIVERED) == longint'(2 * P), $sformatf(
                 "%0d packets delivered after the restart, expected %0d", pkt_count(COUNT_COPIES_DELIVERED), 2 * P));

    void'(pkt_close_flows());
    result.check(pkt_count(COUNT_COPIES_LOST) == 1 && pkt_port_lost(dest) == 1, $sformatf(
                 "%0d copies lost, %0d at port %0d, expected the one cell with the bad pointer",
                 pkt_count(COUNT_COPIES_LOST), pkt_port_lost(dest), dest));
    for (int p = 0; p < P; p++)
      for (int c = 0; c < SEG_COUNTERS; c++) begin
        apb_read(24'(pkt_segmenter_counter(p, c)), value);
        result.check(longint'(value) == pkt_port_count(p, c), $sformatf(
                     "port %0d segmenter %s reads %0d, model %0d", p, seg_counter_e'(c), value, pkt_port_count(p, c)));
      end
    result.check(pkt_errors() == 0, $sformatf("%0d scoreboard errors", pkt_errors()));
    result.check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s, %0d checks failed", result.name, result.failures);
  endtask

  // ---------------------------------------------------------------- TEST LIST
  task automatic run_test(string name, test_result result);
    case (name)
      "model_check": test_model_check(result);
      "smoke": run_traffic(result, PATTERN_UNIFORM, 1'b0, 0.3, 64, 1518, 8000);
      "traffic": test_traffic(result);
      "backpressure": test_backpressure(result);
      "multicast": test_multicast(result);
      "stall": test_stall(result);
      "ingress_errors": test_ingress_errors(result);
      "size_min": test_size_min(result);
      "size_max": test_size_max(result);
      "size_edges": test_size_edges(result);
      "reset_traffic": test_reset_traffic(result);
      "reset_first_cycle": test_reset_first_cycle(result);
      "review_uncorrectable": test_review_uncorrectable(result);
      "review_interleave": test_review_interleave(result);
      "lost_middle": test_lost_middle(result);
      "lost_last": test_lost_last(result);
      "timeout": test_timeout(result);
      "partial_bound": test_partial_bound(result);
      "cm_restart": test_cm_restart(result);
      "cm_fail": test_cm_fail(result);
      "age_marker": test_age_marker(result);
      "im_restart": test_im_restart(result);
      "timeout_late": test_timeout_late(result);
      "reg_area_errors": test_reg_area_errors(result);
      "seg_first_beat": test_seg_first_beat(result);
      "desc_head_parity": test_desc_head_parity(result);
      "stall_limit_lowered": test_stall_limit_lowered(result);
      "class_map_write": test_class_map_write(result);
      "class_map_beat": test_class_map_beat(result);
      "mcast_map_beat": test_mcast_map_beat(result);
      "mcast_map_write": test_mcast_map_write(result);
      "apb_hold": test_apb_hold(result);
      "rate": test_rate(result);
      "om_restart": test_om_restart(result);
      default: $display("TEST FAILED: unknown test %s", name);
    endcase
  endtask
