  // ---------------------------------------------------------------- MODEL
  task automatic test_model_check(test_result result);
    int failures = pkt_model_check();
    result.check(failures == 0, $sformatf("model self-check: %0d failures", failures));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s", result.name);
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
  // cell must be discarded and counted, never delivered short. The timeout is shortened to
  // 8 units so that a packet that lost its last cell is discarded before the counters are read.
  task automatic test_review_uncorrectable(test_result result);
    logic [31:0] hits;
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) apb_write(24'(pkt_reg(PKT_REG_RA_TIMEOUT, p)), 32'd8);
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
    repeat (4 * (16 * 9 + 43)) @(posedge clk);
    apb_read(24'(pkt_reg(PKT_REG_INJ_DONE, 0)), hits);
    void'(pkt_close_flows());
    result.check(hits == 32'(3 * K), $sformatf("%0d injections made", hits));
    result.check(pkt_count(COUNT_COPIES_LOST) > 0 && pkt_count(COUNT_COPIES_LOST) <= longint'(hits),
                 $sformatf("%0d copies lost to %0d uncorrectable rows", pkt_count(COUNT_COPIES_LOST), hits));
    finish(result, 1'b0);
  endtask

  // Every port sends maximum-size packets to the ports of OM 0 at once, so 64 packets are
  // open in the ingress ports together. All must complete and leave.
  task automatic test_review_interleave(test_result result);
    set_class_map(8'b1010_1010);
    for (int round = 0; round < 3; round++)
      for (int p = 0; p < P; p++) void'(pkt_send(p, p % N, round % 2, MAX_BYTES, FAULT_NONE));
    drain(40000);
    finish(result);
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
      default: $display("TEST FAILED: unknown test %s", name);
    endcase
  endtask
