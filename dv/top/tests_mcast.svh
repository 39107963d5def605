  // ---------------------------------------------------------------- MULTICAST MODEL
  import "DPI-C" function int tb_send_mcast(int src, int group, int tc);
  import "DPI-C" function void tb_mc_set_traffic(real fraction, int group_first, int group_count);
  import "DPI-C" function void tb_mc_set_map(int group, int low, int high);
  import "DPI-C" function void tb_mc_random_map(int group, int fanout, int om);
  import "DPI-C" function int tb_mc_map_word(int group, int word);
  import "DPI-C" function void tb_mc_set_direct(int im, int om, int up);
  import "DPI-C" function void tb_mc_set_om(int om, int up);
  import "DPI-C" function void tb_mc_hold_group(int group);
  import "DPI-C" function int tb_mc_front_group(int port);
  import "DPI-C" function int tb_mc_group_pending(int group);
  import "DPI-C" function int tb_mc_line_cells(int group);
  import "DPI-C" function int tb_mc_count(int which);
  import "DPI-C" function int tb_mc_pending(int id, int word);
  import "DPI-C" function int tb_mc_looked_up(int id, int word);
  import "DPI-C" function int tb_cell_in_flight(int id);
  import "DPI-C" function int tb_fx_reg(int which, int index);

  // Shared with rsf_tb_model.h
  typedef enum int {
    MC_CELLS,
    MC_COPIES_EXPECTED,
    MC_COPIES_DELIVERED,
    MC_COPIES_LOST,
    MC_COPIES_REMOVED,
    MC_NO_PATH_CELLS,
    MC_CELLS_PENDING,
    MC_OM_COPIES_REMOVED,
    MC_OM_CELLS
  } mc_count_e;

  typedef enum int {
    FX_MC_LOW,
    FX_MC_HIGH,
    FX_EG_LOST,
    FX_EG_REORDERED,
    FX_EG_CRC_DROPS,
    FX_OB_FREE_ROWS,
    FX_OB_QUEUED_CELLS,
    FX_OB_XOFF,
    FX_OB_ECC_CORRECTED,
    FX_OB_ECC_DROPS,
    FX_OB_PARITY_ERRORS,
    FX_OB_CRC_DROPS,
    FX_OB_LINK_ERRORS,
    FX_TX_ECC_CORRECTED,
    FX_TX_ECC_DROPS,
    FX_IB_PARITY_ERRORS,
    FX_IB_STATUS,
    FX_IA_MSG_PARITY,
    FX_OA_MSG_PARITY,
    FX_CM_FORWARDED,
    FX_IRQ_STATUS,
    FX_IRQ_ENABLE,
    FX_CM_ACTIVE,
    FX_CM_TRIPPED,
    FX_DIRECT_TRIPPED,
    FX_ERR_WINDOW,
    FX_ERR_THRESHOLD,
    FX_FIRST_ERROR,
    FX_LOG_COUNT,
    FX_LOG,
    FX_CM_MASK,
    FX_DIRECT_ACTIVE,
    FX_IB_MC_NO_PATH,
    FX_OB_ROWS_ACCOUNTED,
    FX_OB_MCAST_CELLS,
    FX_OB_MCAST_COPIES,
    FX_OB_MCAST_LOST,
    FX_OB_MCAST_REORDERED,
    FX_OB_MCAST_RESYNCS,
    FX_EG_STALLS,
    FX_EG_STALL_DROPS,
    FX_STALL_SLOTS
  } fx_reg_e;

  // The table clears itself for 1,024 cycles after reset.
  localparam int MC_CLEAR_SLOTS = 260;
  localparam int MC_GROUPS = 1024;

  function automatic logic [23:0] fx_addr(fx_reg_e which, int index);
    return 24'(tb_fx_reg(int'(which), index));
  endfunction

  // ---------------------------------------------------------------- MULTICAST HELPERS
  task automatic mc_program(int group);
    apb_write(fx_addr(FX_MC_LOW, group), tb_mc_map_word(group, 0));
    apb_write(fx_addr(FX_MC_HIGH, group), tb_mc_map_word(group, 1));
  endtask

  // Groups first .. first + count - 1 with random maps, fan-out from 1 to every port.
  task automatic mc_program_random(int first, int count, int max_fanout);
    for (int g = first; g < first + count; g++) begin
      tb_mc_random_map(g, 1 + tb_random(max_fanout), -1);
      mc_program(g);
    end
  endtask

  // No new cell starts at ingress, and every cell already taken is looked up.
  task automatic mc_hold_ingress();
    traffic_on = 1'b0;
    sources_on = 1'b0;
    wait_slots(4);
  endtask

  task automatic mc_release_ingress(bit traffic);
    sources_on = 1'b1;
    traffic_on = traffic;
  endtask

  task automatic mc_wait_delivered(int limit);
    for (int t = 0; t < limit && tb_mc_count(MC_CELLS_PENDING) > 0; t++) wait_slots(1);
  endtask

  // Every copy left once or was written off by the rule of its test.
  task automatic mc_check_copies(test_result result, bit removed_allowed);
    int expected = tb_mc_count(MC_COPIES_EXPECTED);
    int delivered = tb_mc_count(MC_COPIES_DELIVERED);
    int removed = tb_mc_count(MC_COPIES_REMOVED);
    int lost = tb_mc_count(MC_COPIES_LOST);
    $display("RESULT name=%s figure=mcast_copies slot=%0d cells=%0d expected=%0d delivered=%0d removed=%0d lost=%0d",
             result.name, slot_now(), tb_mc_count(MC_CELLS), expected, delivered, removed, lost);
    result.check(tb_mc_count(MC_CELLS) > 0, "no multicast cell was accepted");
    result.check(lost == 0, $sformatf("%0d multicast copies lost", lost));
    result.check(removed_allowed || removed == 0, $sformatf("%0d copies removed with every path up", removed));
    result.check(delivered + removed + lost == expected, $sformatf(
                 "copies: %0d delivered, %0d removed, %0d lost of %0d", delivered, removed, lost, expected));
    result.check(tb_mc_count(MC_CELLS_PENDING) == 0, $sformatf(
                 "%0d multicast cells unresolved", tb_mc_count(MC_CELLS_PENDING)));
  endtask

  task automatic mc_check_reorder(test_result result);
    logic [31:0] value;
    int total = 0;
    for (int p = 0; p < P; p++) begin
      apb_read(fx_addr(FX_EG_REORDERED, p), value);
      total += int'(value);
    end
    $display("RESULT name=%s figure=egress_reordered value=%0d", result.name, total);
    result.check(total == 0, $sformatf("egress REORDERED counters sum to %0d", total));
  endtask

  task automatic mc_check_om_empty(test_result result);
    logic [31:0] free_rows;
    logic [31:0] queued;
    for (int j = 0; j < K; j++) begin
      apb_read(fx_addr(FX_OB_FREE_ROWS, j), free_rows);
      apb_read(fx_addr(FX_OB_QUEUED_CELLS, j), queued);
      result.check(free_rows == CFG.ob_cells && queued == 0, $sformatf(
                   "OM %0d buffer after drain: %0d free rows, %0d queued", j, free_rows, queued));
    end
  endtask

  // A port held by the testbench for fewer slots than STALL_SLOTS is not yet
  // declared stalled, so it still holds its cells.
  task automatic mc_check_not_stalled(test_result result, int om, longint held_from);
    logic [31:0] limit;
    logic [31:0] value;
    int declared = 0;
    int dropped = 0;
    apb_read(fx_addr(FX_STALL_SLOTS, 0), limit);
    for (int l = 0; l < N; l++) begin
      apb_read(fx_addr(FX_EG_STALLS, om * N + l), value);
      declared += int'(value);
      apb_read(fx_addr(FX_EG_STALL_DROPS, om * N + l), value);
      dropped += int'(value);
    end
    result.check(slot_now() - held_from < longint'(limit), $sformatf(
                 "ports of OM %0d held for %0d slots, STALL_SLOTS reads %0d", om, slot_now() - held_from, limit));
    result.check(declared == 0 && dropped == 0, $sformatf(
                 "ports of OM %0d held for %0d slots with STALL_SLOTS %0d: %0d stall declarations, %0d cells dropped",
                 om, slot_now() - held_from, limit, declared, dropped));
  endtask

  // Stamp checks at the OM inputs, and the cells and copies the OMs wrote
  // against the scoreboard. Valid only when no copy was removed or lost.
  task automatic mc_check_om_input(test_result result);
    logic [31:0] value;
    int cells = 0;
    int copies = 0;
    int lost = 0;
    int reordered = 0;
    int resyncs = 0;
    for (int j = 0; j < K; j++) begin
      apb_read(fx_addr(FX_OB_MCAST_CELLS, j), value);
      cells += int'(value);
      apb_read(fx_addr(FX_OB_MCAST_COPIES, j), value);
      copies += int'(value);
      apb_read(fx_addr(FX_OB_MCAST_LOST, j), value);
      lost += int'(value);
      apb_read(fx_addr(FX_OB_MCAST_REORDERED, j), value);
      reordered += int'(value);
      apb_read(fx_addr(FX_OB_MCAST_RESYNCS, j), value);
      resyncs += int'(value);
    end
    $display("RESULT name=%s figure=om_input mcast_cells=%0d mcast_copies=%0d lost=%0d reordered=%0d resyncs=%0d",
             result.name, cells, copies, lost, reordered, resyncs);
    result.check(lost == 0 && reordered == 0 && resyncs == 0, $sformatf(
                 "OM multicast stamp checks: %0d lost, %0d reordered, %0d resyncs", lost, reordered, resyncs));
    result.check(cells == tb_mc_count(MC_OM_CELLS), $sformatf(
                 "OMs wrote %0d multicast cells, scoreboard expects %0d (cells times OMs)", cells,
                 tb_mc_count(MC_OM_CELLS)));
    result.check(copies == tb_mc_count(MC_COPIES_EXPECTED), $sformatf(
                 "OMs linked %0d multicast copies, scoreboard expects %0d", copies, tb_mc_count(MC_COPIES_EXPECTED)));
  endtask

  function automatic int mc_fanout(int group);
    return $countones({tb_mc_map_word(group, 1), tb_mc_map_word(group, 0)});
  endfunction

  // No cell of the group starts at ingress, and every cell of it already taken is looked up.
  task automatic mc_hold_group(int group);
    bit busy;
    tb_mc_hold_group(group);
    @(posedge clk);
    do begin
      busy = 1'b0;
      for (int p = 0; p < P; p++) if (src_busy[p] && tb_mc_front_group(p) == group) busy = 1'b1;
      if (busy) wait_slots(1);
    end while (busy);
    wait_slots(4);
  endtask

  // ---------------------------------------------------------------- MULTICAST TESTS
  // Random groups from one port to all, each port sends to each group, unicast behind.
  task automatic test_mcast_replicate(test_result result);
    int expected[DROP_REASONS];
    int groups = 12;
    wait_slots(MC_CLEAR_SLOTS);
    mc_program_random(16, groups - 3, P);
    tb_mc_random_map(16 + groups - 3, P, -1);  // every port
    mc_program(16 + groups - 3);
    tb_mc_random_map(16 + groups - 2, 1, -1);  // one port
    mc_program(16 + groups - 2);
    tb_mc_random_map(16 + groups - 1, N, K - 1);  // every port of the last OM
    mc_program(16 + groups - 1);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.2);
    for (int g = 0; g < groups; g++) begin
      for (int p = 0; p < P; p++) void'(tb_send_mcast(p, 16 + g, 0));
      wait_slots(N + 4);
    end
    wait_slots(100);
    drain();
    mc_check_copies(result, 0);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Unicast and multicast of one source, output port and class leave in ingress order.
  task automatic test_mcast_order(test_result result);
    int expected[DROP_REASONS];
    int dest = P / 2;
    int group = 40;
    wait_slots(MC_CLEAR_SLOTS);
    tb_mc_set_map(group, dest < 32 ? 32'h1 << dest : 0, dest >= 32 ? 32'h1 << (dest - 32) : 0);
    mc_program(group);
    tb_mc_random_map(group + 1, 3, -1);
    mc_program(group + 1);
    tb_mc_set_map(group + 2, tb_mc_map_word(group + 1, 0) | tb_mc_map_word(group, 0),
                  tb_mc_map_word(group + 1, 1) | tb_mc_map_word(group, 1));
    mc_program(group + 2);

    // unicast A behind 50 queued cells, then multicast B of the same class
    for (int k = 0; k < 50; k++) void'(tb_send_cell(0, dest, 0, FAULT_NONE));
    void'(tb_send_mcast(0, group + 2, 0));
    // interleaved unicast and multicast from every port toward the same port
    for (int k = 0; k < 24; k++)
      for (int p = 0; p < P; p++) begin
        if (k % 2 == 0) void'(tb_send_cell(p, dest, 0, FAULT_NONE));
        else void'(tb_send_mcast(p, group + k % 3, 0));
      end
    tb_mc_set_traffic(0.1, group, 3);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(scaled(3000));
    drain();
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Every port of one IM sends a multicast cell in the same slot, twenty times.
  task automatic test_mcast_im_burst(test_result result);
    int expected[DROP_REASONS];
    int im = K > 1 ? 1 : 0;
    int accepted_before;
    int late = 0;
    wait_slots(MC_CLEAR_SLOTS);
    mc_program_random(100, 8, P);
    tb_mc_random_map(108, K, -1);
    mc_program(108);
    for (int round = 0; round < 20; round++) begin
      accepted_before = tb_count(COUNT_ACCEPTED);
      for (int l = 0; l < N; l++) void'(tb_send_mcast(im * N + l, 100 + tb_random(9), round % 2));
      // the ports take one cell a slot each, so all n are in within two slots
      wait_slots(2);
      if (tb_count(COUNT_ACCEPTED) - accepted_before != N) late++;
      mc_wait_delivered(200);
      result.check(tb_mc_count(MC_CELLS_PENDING) == 0, $sformatf(
                   "round %0d, slot %0d: %0d multicast cells still out after 200 slots", round, slot_now(),
                   tb_mc_count(MC_CELLS_PENDING)));
    end
    result.check(late == 0, $sformatf("%0d rounds took longer than two slots at ingress", late));
    drain();
    mc_check_copies(result, 0);
    no_drops(expected);
    finish(result, expected);
  endtask

  // A long run to sparse groups of two ports on different OMs, with unicast.
  task automatic test_mcast_sparse(test_result result);
    int expected[DROP_REASONS];
    int window = scaled(20000);
    int start;
    real ratio;
    wait_slots(MC_CLEAR_SLOTS);
    for (int g = 0; g < 4; g++) begin
      int a = tb_random(P);
      int b = ((a / N + 1 + tb_random(K - 1)) % K) * N + tb_random(N);
      tb_mc_set_map(200 + g, (a < 32 ? 32'h1 << a : 0) | (b < 32 ? 32'h1 << b : 0),
                    (a >= 32 ? 32'h1 << (a - 32) : 0) | (b >= 32 ? 32'h1 << (b - 32) : 0));
      mc_program(200 + g);
    end
    set_ctrl(1'b0, 1'b0);
    start = int'(slot_now()) + 1;
    tb_set_window(start + scaled(2000), start + scaled(2000) + window);
    tb_mc_set_traffic(0.1, 200, 4);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.5);
    wait_slots(scaled(2000) + window + 1);
    drain();
    ratio = real'(tb_count(COUNT_WINDOW_DELIVERED)) / real'(tb_count(COUNT_WINDOW_OFFERED));
    $display("RESULT name=%s figure=delivered_over_offered value=%0.5f offered=%0d delivered=%0d slots=%0d",
             result.name, ratio, tb_count(COUNT_WINDOW_OFFERED), tb_count(COUNT_WINDOW_DELIVERED), window);
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Every source sends multicast into the ports of OM 0 at more than they can take.
  task automatic test_mcast_overload(test_result result);
    int expected[DROP_REASONS];
    int slots = scaled(4000);
    int out_before = 0;
    int out_after = 0;
    real busy;
    wait_slots(MC_CLEAR_SLOTS);
    for (int g = 0; g < 4; g++) begin
      tb_mc_random_map(300 + g, 2 + tb_random(N - 1), 0);
      mc_program(300 + g);
    end
    tb_mc_set_traffic(1.0, 300, 4);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(200);
    for (int l = 0; l < N; l++) out_before += tb_port_out(l);
    wait_slots(slots);
    for (int l = 0; l < N; l++) out_after += tb_port_out(l);
    busy = real'(out_after - out_before) / real'(N * slots);
    $display("RESULT name=%s figure=om0_port_busy value=%0.4f slots=%0d", result.name, busy, slots);
    result.check(out_after > out_before, "OM 0 sent nothing under overload");
    drain(3000);
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // A direct link leaves service while its IM holds queued multicast cells.
  task automatic test_mcast_direct_mask(test_result result);
    int expected[DROP_REASONS];
    int im = K > 2 ? 2 : 0;
    int om = (im + 1) % K;
    int sent_before;
    int delivered_before;
    int mc_no_path = 0;
    int missing;
    logic [31:0] mask;
    wait_slots(MC_CLEAR_SLOTS);
    for (int g = 0; g < 4; g++) begin
      tb_mc_random_map(400 + g, P / 2 + tb_random(P / 2), -1);
      mc_program(400 + g);
    end
    tb_mc_random_map(404, N, om);  // only the OM that leaves
    mc_program(404);
    tb_mc_set_traffic(0.3, 400, 4);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(200);

    // a backlog of multicast cells in the IM, more than its direct links drain
    for (int k = 0; k < 30; k++)
      for (int l = 0; l < N; l++) void'(tb_send_mcast(im * N + l, 400 + tb_random(5), 0));
    wait_slots(30);

    mc_hold_ingress();
    apb_read(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask);
    apb_write(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask & ~tb_reg(REG_DIRECT_BIT, im * 8 + om));
    tb_mc_set_direct(im, om, 0);
    // cells bound to the link before the mask still go
    wait_slots(8);
    sent_before = direct_tx_cells(im, om);
    delivered_before = tb_mc_count(MC_COPIES_DELIVERED);
    // cells of the group that now has no path are dropped at ingress
    for (int l = 0; l < N; l++) void'(tb_send_mcast(im * N + l, 404, 0));
    mc_release_ingress(1'b1);
    wait_slots(scaled(3000));
    result.check(direct_tx_cells(im, om) == sent_before, $sformatf(
                 "masked direct link %0d to %0d carried %0d cells after the mask", im, om,
                 direct_tx_cells(im, om) - sent_before));
    result.check(tb_mc_count(MC_COPIES_DELIVERED) > delivered_before,
                 "no multicast copy left after the mask");
    drain();
    // A removed copy is written off when a later cell of its flow passes it.
    // Flows with no later cell are closed here, before the copies are counted.
    missing = tb_close_flows();
    result.check(missing == 0, $sformatf("%0d accepted cells or copies never left", missing));
    // Cells of the single-OM group from the backlog that were still at their line
    // cards when the link left have no path either, so N is a lower bound.
    result.check(tb_mc_count(MC_NO_PATH_CELLS) >= N, $sformatf(
                 "%0d multicast cells without a path were taken at ingress, %0d sent after the mask",
                 tb_mc_count(MC_NO_PATH_CELLS), N));
    // The input buffer counts one removed copy per cell and OM, however many
    // ports of that OM the map holds. Those removals are not ingress drops, so
    // only the cells without a path at ingress are summed as no-path drops.
    for (int i = 0; i < K; i++) begin
      logic [31:0] value;
      apb_read(fx_addr(FX_IB_MC_NO_PATH, i), value);
      mc_no_path += int'(value);
    end
    result.check(mc_no_path == tb_mc_count(MC_OM_COPIES_REMOVED), $sformatf(
                 "MC_NO_PATH sums to %0d, scoreboard removed %0d copies by OM (%0d by port)", mc_no_path,
                 tb_mc_count(MC_OM_COPIES_REMOVED), tb_mc_count(MC_COPIES_REMOVED)));
    result.check(mc_no_path > 0, "no queued multicast copy was removed");
    result_line(result, $sformatf("removed_copies_by_port=%0d removed_copies_by_om=%0d mc_no_path=%0d no_path_cells=%0d",
                                  tb_mc_count(MC_COPIES_REMOVED), tb_mc_count(MC_OM_COPIES_REMOVED), mc_no_path,
                                  tb_mc_count(MC_NO_PATH_CELLS)));
    mc_check_copies(result, 1);
    no_drops(expected);
    expected[DROP_NO_PATH] = tb_mc_count(MC_NO_PATH_CELLS);
    finish(result, expected);
  endtask

  function automatic logic [63:0] mc_pending_ports(int id);
    return {32'(tb_mc_pending(id, 1)), 32'(tb_mc_pending(id, 0))};
  endfunction

  function automatic logic [63:0] mc_om_ports(int om);
    logic [63:0] ports = '0;
    for (int l = 0; l < N; l++) ports[om*N+l] = 1'b1;
    return ports;
  endfunction

  task automatic mc_add_port(int group, int port);
    tb_mc_set_map(group, tb_mc_map_word(group, 0) | (port < 32 ? 32'h1 << port : 0),
                  tb_mc_map_word(group, 1) | (port >= 32 ? 32'h1 << (port - 32) : 0));
  endtask

  // The ports of one OM stall until its class 0 is in xoff with nothing of that
  // class left queued toward it. Each IM then sends one multicast cell to that
  // OM and to others, followed by unicast to the other OMs.
  task automatic test_mcast_xoff(test_result result);
    int expected[DROP_REASONS];
    int om = K - 1;
    // A stalled port holds six cells past the class count, four in its transmit
    // FIFO and two in the egress port, so at least 2n cells of the fill count.
    int fill = 24 + 8 * N;
    int window = 300;
    // The arbiters see the fall within two slots and a copy at the head of its
    // queue then needs no more than the zero-load latency limit.
    int wait_limit = 16;
    int mc_id[K];
    int unicast_id[$];
    logic [63:0] om_ports = mc_om_ports(om);
    logic [31:0] value;
    int empty_wait = -1;
    int xoff_low = 0;
    int samples = 0;
    int unicast_held = 0;
    int copies_held = 0;
    int om_copies_sent = 0;
    longint fall = -1;
    longint done = -1;
    longint held_from;
    wait_slots(MC_CLEAR_SLOTS);
    for (int l = 0; l < N; l++) stalled_ports[om*N+l] = 1'b1;
    ready_mode = 2;
    held_from = slot_now();

    // fill the stalled OM with cells that all fit in it
    for (int k = 0; k < fill; k++) void'(tb_send_cell((k * 5) % P, om * N + k % N, 0, FAULT_NONE));
    while (slot_now() < held_from + 400 && empty_wait < 0) begin
      int queued = 0;
      wait_slots(1);
      for (int i = 0; i < K; i++) begin
        apb_read(24'(tb_reg(REG_IB_QUEUED_CELLS, i)), value);
        queued += int'(value);
      end
      if (queued == 0 && tb_count(COUNT_ACCEPTED) == fill) empty_wait = int'(slot_now() - held_from);
    end
    result.check(empty_wait >= 0, "the unicast fill did not leave the IMs");

    // The thresholds drop only now. Set before the fill, the count of an
    // arrival burst reaches 24 while the reads into the transmit FIFOs lag,
    // and xoff holds the last cells of the fill in their IMs.
    apb_write(24'(tb_reg(REG_OB_XOFF_ON, 0)), 24);
    apb_write(24'(tb_reg(REG_OB_XOFF_OFF, 0)), 8);
    wait_slots(2);
    apb_read(fx_addr(FX_OB_XOFF, om), value);
    result.check(value[0], $sformatf("OM %0d XOFF reads %0x with %0d cells in its stalled ports", om, value, fill));
    mc_check_not_stalled(result, om, held_from);

    // one multicast cell per IM toward the stalled OM and at least one other OM
    for (int i = 0; i < K; i++) begin
      tb_mc_random_map(500 + i, 1 + tb_random(P / 2), -1);
      mc_add_port(500 + i, om * N + i % N);
      mc_add_port(500 + i, (i % (K - 1)) * N + i % N);
      mc_program(500 + i);
    end
    for (int i = 0; i < K; i++) mc_id[i] = tb_send_mcast(i * N, 500 + i, 0);

    // unicast of the same class toward the other OMs
    for (int t = 0; t < window; t++) begin
      for (int p = 0; p < P; p++)
        if (tb_random(100) < 30)
          unicast_id.push_back(tb_send_cell(p, ((om + 1 + tb_random(K - 1)) % K) * N + tb_random(N), 0, FAULT_NONE));
      if (t % 20 == 0) begin
        apb_read(fx_addr(FX_OB_XOFF, om), value);
        samples++;
        if (!value[0]) xoff_low++;
      end
      wait_slots(1);
    end
    wait_slots(40);

    foreach (unicast_id[k]) if (tb_cell_in_flight(unicast_id[k]) != 0) unicast_held++;
    for (int i = 0; i < K; i++) begin
      logic [63:0] pending = mc_pending_ports(mc_id[i]);
      if ((pending & ~om_ports) != 0) copies_held++;
      if ((pending & om_ports) == 0) om_copies_sent++;
    end
    result.check(xoff_low == 0, $sformatf("class 0 xoff of OM %0d was low in %0d of %0d samples with its ports stalled",
                                          om, xoff_low, samples));
    result.check(unicast_held == 0, $sformatf(
                 "%0d of %0d unicast cells toward the other OMs were held back while OM %0d was in xoff", unicast_held,
                 unicast_id.size(), om));
    result.check(copies_held == 0, $sformatf(
                 "%0d of %0d multicast cells still owed copies to OMs out of xoff", copies_held, K));
    result.check(om_copies_sent == 0, $sformatf("%0d multicast copies reached OM %0d in xoff", om_copies_sent, om));
    if (xoff_low == 0 && copies_held == 0 && om_copies_sent == 0) cover_corner(CORNER_MCAST_XOFF);

    mc_check_not_stalled(result, om, held_from);

    // release and time the copies from the xoff fall
    stalled_ports = '0;
    for (int t = 0; t < 2000 && done < 0; t++) begin
      bit owed = 1'b0;
      wait_slots(1);
      if (fall < 0) begin
        apb_read(fx_addr(FX_OB_XOFF, om), value);
        if (value[1:0] == 0) fall = slot_now();
      end
      for (int i = 0; i < K; i++) if (mc_pending_ports(mc_id[i]) != 0) owed = 1'b1;
      if (!owed) done = slot_now();
    end
    ready_mode = 0;
    result.check(fall >= 0, $sformatf("xoff of OM %0d never fell after its ports were released", om));
    result.check(done >= 0, "the multicast copies toward the released OM never left");
    result.check(fall < 0 || done < 0 || done - fall <= longint'(wait_limit), $sformatf(
                 "the last multicast copy left %0d slots after the xoff fall, limit %0d", done - fall, wait_limit));
    result_line(result, $sformatf(
                "om=%0d unicast_window=%0d unicast_held=%0d copies_held=%0d xoff_samples=%0d xoff_low=%0d fall_to_last_copy=%0d",
                om, unicast_id.size(), unicast_held, copies_held, samples, xoff_low, done - fall));

    drain(2000);
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // As mcast_xoff, with several multicast cells queued behind the head of every
  // IM and unicast of the same class from every port to the other OMs during the
  // xoff. The copies to the other OMs leave during the xoff, the unicast keeps
  // its delay over the shadow switch, and the copies toward the stalled OM leave
  // one slot apart per IM once the xoff falls.
  task automatic test_mcast_xoff_queue(test_result result);
    int expected[DROP_REASONS];
    int om = K - 1;
    int fill = 24 + 8 * N;
    int cells_per_im = 6;
    int window = 300;
    // zero-load limit, one copy a slot on each direct link, and the cells
    // still queued at the OM's ports when xoff falls
    int wait_limit = 16 + cells_per_im + 8 / N;
    int mc_id[$];
    int unicast_id[$];
    logic [63:0] om_ports = mc_om_ports(om);
    logic [31:0] value;
    int empty_wait = -1;
    int backlog;
    int xoff_low = 0;
    int samples = 0;
    int unicast_held = 0;
    int copies_held = 0;
    int om_copies_sent = 0;
    int accepted;
    real base;
    real excess;
    longint fall = -1;
    longint done = -1;
    longint held_from;
    wait_slots(MC_CLEAR_SLOTS);

    // pipeline latency from lone unicast cells
    tb_clear_delay();
    tb_set_window(0, 32'h7fffffff);
    for (int k = 0; k < 16; k++) begin
      void'(tb_send_cell(tb_random(P), ((om + 1 + tb_random(K - 1)) % K) * N + tb_random(N), 0, FAULT_NONE));
      for (int t = 0; t < 64 && tb_count(COUNT_DELIVERED) < k + 1; t++) wait_slots(1);
    end
    base = tb_delay(DELAY_MEAN);
    tb_clear_delay();
    tb_set_window(0, 0);

    // stalled OM filled
    for (int l = 0; l < N; l++) stalled_ports[om*N+l] = 1'b1;
    ready_mode = 2;
    held_from = slot_now();
    accepted = tb_count(COUNT_ACCEPTED);
    for (int k = 0; k < fill; k++) void'(tb_send_cell((k * 5) % P, om * N + k % N, 0, FAULT_NONE));
    while (slot_now() < held_from + 400 && empty_wait < 0) begin
      int queued = 0;
      wait_slots(1);
      for (int i = 0; i < K; i++) begin
        apb_read(24'(tb_reg(REG_IB_QUEUED_CELLS, i)), value);
        queued += int'(value);
      end
      if (queued == 0 && tb_count(COUNT_ACCEPTED) == accepted + fill) empty_wait = int'(slot_now() - held_from);
    end
    result.check(empty_wait >= 0, "the unicast fill did not leave the IMs");

    // The thresholds drop only now. Set before the fill, the count of an
    // arrival burst reaches 24 while the reads into the transmit FIFOs lag,
    // and xoff holds the last cells of the fill in their IMs.
    apb_write(24'(tb_reg(REG_OB_XOFF_ON, 0)), 24);
    apb_write(24'(tb_reg(REG_OB_XOFF_OFF, 0)), 8);
    wait_slots(2);
    apb_read(fx_addr(FX_OB_XOFF, om), value);
    result.check(value[0], $sformatf("OM %0d XOFF reads %0x with %0d cells in its stalled ports", om, value, fill));
    mc_check_not_stalled(result, om, held_from);

    // Each cell names one port of the stalled OM, so the copies that follow the
    // fall spread over its ports and do not raise xoff again.
    for (int i = 0; i < K; i++)
      for (int k = 0; k < cells_per_im; k++) begin
        int group = 600 + i * cells_per_im + k;
        tb_mc_set_map(group, 0, 0);
        mc_add_port(group, om * N + (i + k) % N);
        mc_add_port(group, ((om + 1 + tb_random(K - 1)) % K) * N + tb_random(N));
        if (tb_random(2) == 1) mc_add_port(group, ((om + 1 + tb_random(K - 1)) % K) * N + tb_random(N));
        mc_program(group);
        mc_id.push_back(tb_send_mcast(i * N + k % N, group, 0));
      end
    backlog = 1;
    for (int t = 0; t < 100 && backlog > 0; t++) begin
      backlog = 0;
      for (int p = 0; p < P; p++) backlog += tb_line_backlog(p);
      wait_slots(1);
    end
    result.check(backlog == 0, "the multicast cells were not all taken by their IMs");

    // unicast of the same class toward the other OMs, the only cells measured
    tb_clear_delay();
    tb_set_window(0, 32'h7fffffff);
    for (int t = 0; t < window; t++) begin
      for (int p = 0; p < P; p++)
        if (tb_random(100) < 30)
          unicast_id.push_back(tb_send_cell(p, ((om + 1 + tb_random(K - 1)) % K) * N + tb_random(N), 0, FAULT_NONE));
      if (t % 20 == 0) begin
        apb_read(fx_addr(FX_OB_XOFF, om), value);
        samples++;
        if (!value[0]) xoff_low++;
      end
      wait_slots(1);
    end
    wait_slots(40);

    foreach (unicast_id[k]) if (tb_cell_in_flight(unicast_id[k]) != 0) unicast_held++;
    foreach (mc_id[k]) begin
      logic [63:0] pending = mc_pending_ports(mc_id[k]);
      if ((pending & ~om_ports) != 0) copies_held++;
      if ((pending & om_ports) == 0) om_copies_sent++;
    end
    result.check(xoff_low == 0, $sformatf("class 0 xoff of OM %0d was low in %0d of %0d samples with its ports stalled",
                                          om, xoff_low, samples));
    result.check(unicast_held == 0, $sformatf(
                 "%0d of %0d unicast cells toward the other OMs were held back while OM %0d was in xoff", unicast_held,
                 unicast_id.size(), om));
    result.check(copies_held == 0, $sformatf(
                 "%0d of %0d multicast cells still owed copies to OMs out of xoff", copies_held, mc_id.size()));
    result.check(om_copies_sent == 0, $sformatf("%0d multicast copies reached OM %0d in xoff", om_copies_sent, om));
    if (xoff_low == 0 && copies_held == 0 && om_copies_sent == 0) cover_corner(CORNER_MCAST_XOFF);

    mc_check_not_stalled(result, om, held_from);

    // release and time the copies from the xoff fall
    stalled_ports = '0;
    for (int t = 0; t < 2000 && done < 0; t++) begin
      bit owed = 1'b0;
      wait_slots(1);
      if (fall < 0) begin
        apb_read(fx_addr(FX_OB_XOFF, om), value);
        if (value[1:0] == 0) fall = slot_now();
      end
      foreach (mc_id[k]) if (mc_pending_ports(mc_id[k]) != 0) owed = 1'b1;
      if (!owed) done = slot_now();
    end
    ready_mode = 0;
    result.check(fall >= 0, $sformatf("xoff of OM %0d never fell after its ports were released", om));
    result.check(done >= 0, "the multicast copies toward the released OM never left");
    result.check(fall < 0 || done < 0 || done - fall <= longint'(wait_limit), $sformatf(
                 "the last multicast copy left %0d slots after the xoff fall, limit %0d", done - fall, wait_limit));

    // every unicast cell of the window, held ones included
    drain(2000);
    excess = tb_delay(DELAY_MEAN) - base - tb_delay(DELAY_SHADOW_MEAN);
    result.figure("unicast mean delay over the shadow switch during the xoff (slots, limit 3)",
                  $sformatf("%0.2f", excess), tb_count(COUNT_DELAY_CELLS) == unicast_id.size() && excess <= 3.0);
    result_line(result, $sformatf(
                "om=%0d mcast_cells=%0d unicast_window=%0d unicast_held=%0d copies_held=%0d xoff_samples=%0d xoff_low=%0d pipeline=%0.2f mean_delay=%0.2f shadow_mean=%0.2f excess=%0.2f fall_to_last_copy=%0d",
                om, mc_id.size(), unicast_id.size(), unicast_held, copies_held, samples, xoff_low, base,
                tb_delay(DELAY_MEAN), tb_delay(DELAY_SHADOW_MEAN), excess, done - fall));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // One IM floods multicast cells whose heads wait for an OM in xoff. Admission
  // must stop at the multicast limit and hold the line cards back, with every
  // refused cycle counted in STALL_CYCLES and no drop, while a unicast port of
  // the same IM is never held back.
  task automatic test_mcast_admission(test_result result);
    int expected[DROP_REASONS];
    int im = 0;
    int om = K - 1;
    int other_om = (om + 1) % K;
    int unicast_port = im * N + N - 1;
    int limit = CFG.ib_cells / 8 - 2 * N - 8;
    int per_port = CFG.ib_cells / 8 / (N - 1) + 4;  // more than the bound over the n - 1 ports
    int unicast_sent = 0;
    int admitted_before[N];
    int admitted = 0;
    int admitted_later = 0;
    int queued;
    int unicast_id[$];
    int unicast_held = 0;
    logic [31:0] value;
    wait_slots(MC_CLEAR_SLOTS);
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'h2);
    tb_set_class_map(2);
    apb_write(24'(tb_reg(REG_OB_XOFF_ON, 0)), 16);
    apb_write(24'(tb_reg(REG_OB_XOFF_OFF, 0)), 8);
    for (int l = 0; l < N; l++) stalled_ports[om*N+l] = 1'b1;
    ready_mode = 2;

    // class 0 xoff at the stalled OM from other IMs' unicast
    for (int k = 0; k < 16 + 8 * N; k++) void'(tb_send_cell(N + k % (P - N), om * N + k % N, 0, FAULT_NONE));
    for (int t = 0; t < 200; t++) begin
      wait_slots(1);
      apb_read(fx_addr(FX_OB_XOFF, om), value);
      if (value[0]) break;
    end
    result.check(value[0], $sformatf("OM %0d never went into xoff", om));

    // A marker toward every OM but one, so every cell puts k - 1 markers in the page
    // RAM. The OM left out takes the unicast, because a waiting class 0 marker at
    // the head of an OM's queue holds back class 1 toward that OM as well.
    tb_mc_set_map(700, 0, 0);
    for (int j = 0; j < K; j++) if (j != other_om) mc_add_port(700, j * N + j % N);
    mc_program(700);
    for (int p = 0; p < P; p++) begin
      apb_write(24'(tb_reg(REG_IN_STALL_CYCLES, p)), 0);
      stall_seen[p] = 0;
    end
    for (int l = 0; l < N - 1; l++) begin
      read_reg(REG_INGRESS_CELLS, im * N + l, admitted_before[l]);
      for (int k = 0; k < per_port; k++) void'(tb_send_mcast(im * N + l, 700, 0));
    end

    // class 1 unicast from the last port of the IM to another OM
    for (int t = 0; t < 200; t++) begin
      if (t % 2 == 0) begin
        unicast_id.push_back(tb_send_cell(unicast_port, other_om * N + tb_random(N), 1, FAULT_NONE));
        unicast_sent++;
      end
      wait_slots(1);
    end
    for (int l = 0; l < N - 1; l++) begin
      read_reg(REG_INGRESS_CELLS, im * N + l, value);
      admitted += value - admitted_before[l];
    end
    read_reg(REG_IB_QUEUED_CELLS, im, queued);
    wait_slots(50);
    for (int l = 0; l < N - 1; l++) begin
      read_reg(REG_INGRESS_CELLS, im * N + l, value);
      admitted_later += value - admitted_before[l];
    end
    foreach (unicast_id[k]) if (tb_cell_in_flight(unicast_id[k]) != 0) unicast_held++;

    result.check(admitted >= limit && admitted <= CFG.ib_cells / 8, $sformatf(
                 "IM %0d admitted %0d multicast cells behind xoff, expected %0d to %0d", im, admitted, limit,
                 CFG.ib_cells / 8));
    result.check(admitted_later == admitted, $sformatf(
                 "IM %0d admitted %0d more multicast cells while none could leave", im, admitted_later - admitted));
    for (int l = 0; l < N - 1; l++)
      result.check(stall_seen[im*N+l] > 0, $sformatf("multicast port %0d was never held back", im * N + l));
    result.check(stall_seen[unicast_port] == 0, $sformatf(
                 "unicast port %0d was held back for %0d cycles by the multicast limit", unicast_port,
                 stall_seen[unicast_port]));
    result.check(unicast_held == 0, $sformatf(
                 "%0d of %0d class 1 unicast cells to OM %0d did not leave while the multicast cells waited",
                 unicast_held, unicast_sent, other_om));
    result_line(result, $sformatf(
                "im=%0d limit=%0d bound=%0d admitted=%0d ib_queued=%0d stall_cycles=%0d unicast_sent=%0d unicast_held=%0d",
                im, limit, CFG.ib_cells / 8, admitted, queued, stall_seen[im*N], unicast_sent, unicast_held));

    // STALL_CYCLES is compared once the ports run again, so no stall goes on during the read
    stalled_ports = '0;
    ready_mode = 0;
    drain(3000);
    for (int p = 0; p < P; p++) begin
      read_reg(REG_IN_STALL_CYCLES, p, value);
      result.check(value == stall_seen[p], $sformatf(
                   "port %0d STALL_CYCLES reads %0d, tvalid waited on tready for %0d cycles", p, value, stall_seen[p]));
    end
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // A group is rewritten while its cells wait in the IMs.
  task automatic test_mcast_rewrite(test_result result);
    int expected[DROP_REASONS];
    int group = 600;
    int waiting;
    wait_slots(MC_CLEAR_SLOTS);
    tb_mc_random_map(group, P / 2, -1);
    mc_program(group);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.2);
    // every port sends 20 cells at line rate, four times what a direct link drains
    for (int k = 0; k < 20; k++) for (int p = 0; p < P; p++) void'(tb_send_mcast(p, group, 0));
    while (tb_mc_line_cells(group) > 0) wait_slots(1);
    wait_slots(3);
    waiting = tb_mc_count(MC_CELLS_PENDING);
    $display("RESULT name=%s figure=cells_waiting_at_rewrite value=%0d", result.name, waiting);
    result.check(waiting > 0, "no multicast cell was waiting when the group was rewritten");
    // the new map shares no port with the old one where the build allows it
    tb_mc_set_map(group, ~tb_mc_map_word(group, 0), ~tb_mc_map_word(group, 1));
    tb_mc_set_map(group, tb_mc_map_word(group, 0) & ((P >= 32) ? 32'hffffffff : (32'h1 << P) - 1),
                  P > 32 ? tb_mc_map_word(group, 1) & ((P >= 64) ? 32'hffffffff : (32'h1 << (P - 32)) - 1) : 0);
    mc_program(group);
    for (int k = 0; k < 10; k++) for (int p = 0; p < P; p++) void'(tb_send_mcast(p, group, 1));
    wait_slots(400);
    drain();
    mc_check_copies(result, 0);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // One access to the table with a long wait allowed: true when it answered without pslverr.
  task automatic mc_table_access(input bit write, input logic [23:0] addr, input logic [31:0] wdata,
                                 output logic [31:0] rdata, output bit error, output int waited);
    waited = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 4096) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    rdata = prdata;
    error = pslverr || !pready;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // Table reads right after reset and among lookups wait and answer, never pslverr.
  task automatic test_mcast_table_access(test_result result);
    int expected[DROP_REASONS];
    logic [31:0] value;
    bit error;
    int waited;
    int errors = 0;
    int wrong = 0;

    // right after a reset, while the table clears
    traffic_on = 1'b0;
    assert_reset();
    drop_sources();
    tb_restart();
    clear_link_counts();
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    mc_table_access(1'b0, fx_addr(FX_MC_LOW, 7), 0, value, error, waited);
    $display("RESULT name=%s figure=read_after_reset_wait value=%0d", result.name, waited);
    result.check(!error && value == 0, $sformatf(
                 "table read right after reset: pslverr %0d, data %08x after %0d cycles", error, value, waited));
    tb_mc_random_map(7, P / 2, -1);
    mc_table_access(1'b1, fx_addr(FX_MC_LOW, 7), tb_mc_map_word(7, 0), value, error, waited);
    result.check(!error, "table write during the clear ended with pslverr");
    mc_table_access(1'b1, fx_addr(FX_MC_HIGH, 7), tb_mc_map_word(7, 1), value, error, waited);
    result.check(!error, "table write during the clear ended with pslverr");
    wait_slots(MC_CLEAR_SLOTS);
    mc_table_access(1'b0, fx_addr(FX_MC_LOW, 7), 0, value, error, waited);
    result.check(!error && value == tb_mc_map_word(7, 0), $sformatf(
                 "group 7 written during the clear reads %08x, expected %08x", value, tb_mc_map_word(7, 0)));
    mc_program(7);

    // among lookups on both table copies
    mc_program_random(8, 8, P);
    tb_mc_set_traffic(1.0, 7, 9);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.2);
    for (int k = 0; k < 300; k++) begin
      int group = 7 + tb_random(9);
      int word = tb_random(2);
      repeat (tb_random(4)) @(posedge clk);
      mc_table_access(1'b0, fx_addr(word != 0 ? FX_MC_HIGH : FX_MC_LOW, group), 0, value, error, waited);
      if (error) begin
        errors++;
        if (errors == 1) $display("table read of group %0d word %0d ended with pslverr in slot %0d", group,
                                  word, slot_now());
      end else if (value != tb_mc_map_word(group, word)) begin
        wrong++;
      end
    end
    result.check(errors == 0, $sformatf("%0d of 300 table reads among lookups ended with pslverr", errors));
    result.check(wrong == 0, $sformatf("%0d of 300 table reads among lookups returned a wrong map", wrong));
    drain();
    mc_check_copies(result, 0);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Unicast by pattern and multicast to random groups of 2 to P ports. The load
  // is that of the output ports, of which a fifth is multicast copies, so the
  // cell rate at ingress is 0.8 load plus 0.2 load over the mean fan-out.
  // +pattern, +bursty, +load=percent, +slots (scaled by +quick)
  task automatic test_mcast_mix(test_result result);
    int expected[DROP_REASONS];
    string pattern_name = "uniform";
    pattern_e pattern;
    bit bursty;
    int load_percent;
    int slots;
    int groups = 32;
    int first = 800;
    int copies = 0;
    real fanout;
    real load;
    real mcast_rate;
    real cell_rate;
    void'($value$plusargs("pattern=%s", pattern_name));
    if (!pattern_from_name(pattern_name, pattern)) result.check(1'b0, {"unknown pattern ", pattern_name});
    bursty = $test$plusargs("bursty");
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 60;
    if (!$value$plusargs("slots=%d", slots)) slots = 4000;
    slots = scaled(slots);
    load = real'(load_percent) / 100.0;

    wait_slots(MC_CLEAR_SLOTS);
    for (int g = first; g < first + groups; g++) begin
      tb_mc_random_map(g, 2 + tb_random(P - 1), -1);
      mc_program(g);
      copies += mc_fanout(g);
    end
    fanout = real'(copies) / real'(groups);
    mcast_rate = 0.2 * load / fanout;
    cell_rate = 0.8 * load + mcast_rate;

    // traffic classes 1, 3, 5 and 7 in class 1
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'haa);
    tb_set_class_map(32'haa);
    tb_mc_set_traffic(mcast_rate / cell_rate, first, groups);
    tb_set_traffic(int'(pattern), int'(bursty), cell_rate, 32'hff);
    traffic_on = 1'b1;
    wait_slots(slots);
    drain(2000);

    result_line(result, $sformatf(
                "pattern=%s bursty=%0d load=%0.2f fanout=%0.2f cell_rate=%0.4f slots=%0d cells=%0d mcast_cells=%0d copies=%0d",
                pattern_name, bursty, load, fanout, cell_rate, slots, tb_count(COUNT_ACCEPTED),
                tb_mc_count(MC_CELLS), tb_mc_count(MC_COPIES_DELIVERED)));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_input(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Every group of the table is written and used by at least one cell, and a
  // sample of 64 groups is read back.
  task automatic test_mcast_all_groups(test_result result);
    int expected[DROP_REASONS];
    int wrong = 0;
    int cells_per_group = 1;
    logic [31:0] value;
    if (!$value$plusargs("cells=%d", cells_per_group)) cells_per_group = 1;
    wait_slots(MC_CLEAR_SLOTS);

    // The high words stay as the clear left them when no port is above 31.
    for (int g = 0; g < MC_GROUPS; g++) begin
      tb_mc_random_map(g, 1 + tb_random(P), -1);
      apb_write(fx_addr(FX_MC_LOW, g), tb_mc_map_word(g, 0));
      if (P > 32) apb_write(fx_addr(FX_MC_HIGH, g), tb_mc_map_word(g, 1));
    end
    for (int k = 0; k < 64; k++) begin
      int g = tb_random(MC_GROUPS);
      for (int word = 0; word < 2; word++) begin
        apb_read(fx_addr(word != 0 ? FX_MC_HIGH : FX_MC_LOW, g), value);
        if (value != tb_mc_map_word(g, word)) begin
          wrong++;
          if (wrong <= 4)
            $display("group %0d word %0d reads %08x, written %08x", g, word, value, tb_mc_map_word(g, word));
        end
      end
    end
    result.check(wrong == 0, $sformatf("%0d of 128 table words read back wrong", wrong));

    // group g from port g mod P, classes alternating, with unicast behind
    tb_set_class_map(32'h2);
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'h2);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.1);
    for (int k = 0; k < cells_per_group; k++)
      for (int g = 0; g < MC_GROUPS; g++) void'(tb_send_mcast((g + k) % P, g, (g / P) % 2));
    while (tb_mc_line_cells(-1) > 0) wait_slots(8);
    drain(2000);
    result.check(tb_mc_count(MC_CELLS) == cells_per_group * MC_GROUPS, $sformatf(
                 "%0d multicast cells accepted of %0d sent", tb_mc_count(MC_CELLS), cells_per_group * MC_GROUPS));
    result_line(result, $sformatf("groups=%0d mcast_cells=%0d copies=%0d", MC_GROUPS, tb_mc_count(MC_CELLS),
                                  tb_mc_count(MC_COPIES_DELIVERED)));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_input(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // One source port sends more than 2^16 multicast cells at line rate to ports
  // of two OMs, so both OM input contexts of the flow see the stamp wrap. A
  // unicast cell to one of those ports, in the same class, follows every 128th.
  task automatic test_mcast_stamp_wrap(test_result result);
    int expected[DROP_REASONS];
    int src = 1;
    int group = 900;
    int far_port = (K - 1) * N + 2;
    int near_port = N + 3;
    int cells = 65536 + 512;
    int batch = 256;
    logic [31:0] value;
    int egress_lost = 0;
    wait_slots(MC_CLEAR_SLOTS);
    tb_mc_set_map(group, 0, 0);
    mc_add_port(group, far_port);
    mc_add_port(group, near_port);
    mc_program(group);

    // the line card is refilled a batch at a time to keep the model small
    for (int k = 0; k < cells; k += batch) begin
      while (tb_line_backlog(src) > batch) wait_slots(16);
      // The log is a file, so each progress line is flushed to show a long run moving.
      if (k % 8192 == 0) begin
        $display("slot %0d: %0d multicast cells given to the line card, %0d accepted", slot_now(), k,
                 tb_mc_count(MC_CELLS));
        $fflush();
      end
      for (int b = 0; b < batch; b++) begin
        void'(tb_send_mcast(src, group, 0));
        if ((k + b) % 128 == 127) void'(tb_send_cell(src, far_port, 0, FAULT_NONE));
      end
    end
    drain();

    for (int p = 0; p < P; p++) begin
      apb_read(fx_addr(FX_EG_LOST, p), value);
      egress_lost += int'(value);
    end
    result.check(egress_lost == 0, $sformatf("egress LOST counters sum to %0d", egress_lost));
    result.check(tb_mc_count(MC_CELLS) == cells, $sformatf("%0d multicast cells accepted of %0d", tb_mc_count(MC_CELLS),
                                                          cells));
    result_line(result, $sformatf("src=%0d ports=%0d,%0d mcast_cells=%0d copies=%0d unicast=%0d", src, far_port,
                                  near_port, tb_mc_count(MC_CELLS), tb_mc_count(MC_COPIES_DELIVERED), cells / 128));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_input(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // A group carrying traffic is rewritten again and again while unicast and
  // other groups keep the fabric loaded. Around each rewrite the cells of that
  // group wait at their line cards, so every cell is looked up on one known map.
  task automatic test_mcast_rewrite_load(test_result result);
    int expected[DROP_REASONS];
    int first = 620;
    int groups = 2;
    int rewrites = 16;
    int copies = 0;
    int waiting_max = 0;
    int rewrites_waiting = 0;
    int bad_accounted = 0;
    real fanout;
    real mcast_rate;
    real cell_rate;
    logic [31:0] value;
    wait_slots(MC_CLEAR_SLOTS);
    for (int g = first; g < first + groups; g++) begin
      tb_mc_random_map(g, 2 + tb_random(P - 1), -1);
      mc_program(g);
      copies += mc_fanout(g);
    end
    fanout = real'(copies) / real'(groups);

    // mean output load 0.7, half of it multicast copies
    mcast_rate = 0.35 / fanout;
    cell_rate = 0.35 + mcast_rate;
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'haa);
    tb_set_class_map(32'haa);
    tb_mc_set_traffic(mcast_rate / cell_rate, first, groups);
    tb_set_traffic(int'(PATTERN_UNIFORM), 0, cell_rate, 32'hff);
    traffic_on = 1'b1;
    wait_slots(100);

    for (int r = 0; r < rewrites; r++) begin
      int waiting;
      wait_slots(scaled(200) + tb_random(16));
      mc_hold_group(first);
      waiting = tb_mc_group_pending(first);
      if (waiting > 0) rewrites_waiting++;
      if (waiting > waiting_max) waiting_max = waiting;
      tb_mc_random_map(first, 2 + tb_random(P - 1), -1);
      mc_program(first);
      tb_mc_hold_group(-1);
      for (int j = 0; j < K; j++) begin
        apb_read(fx_addr(FX_OB_ROWS_ACCOUNTED, j), value);
        if (value != CFG.ob_cells) begin
          bad_accounted++;
          if (bad_accounted <= 4)
            $display("slot %0d: OM %0d ROWS_ACCOUNTED reads %0d, capacity %0d", slot_now(), j, value, CFG.ob_cells);
        end
      end
    end
    drain(2000);

    result.check(rewrites_waiting > rewrites / 2, $sformatf(
                 "cells of the group waited in the fabric at only %0d of %0d rewrites", rewrites_waiting, rewrites));
    result.check(bad_accounted == 0, $sformatf("%0d ROWS_ACCOUNTED reads under traffic differ from the capacity",
                                               bad_accounted));
    for (int j = 0; j < K; j++) begin
      logic [31:0] free_rows;
      logic [31:0] queued;
      apb_read(fx_addr(FX_OB_ROWS_ACCOUNTED, j), value);
      apb_read(fx_addr(FX_OB_FREE_ROWS, j), free_rows);
      apb_read(fx_addr(FX_OB_QUEUED_CELLS, j), queued);
      result.check(value == CFG.ob_cells && free_rows + queued == CFG.ob_cells, $sformatf(
                   "OM %0d after drain: %0d free rows, %0d queued, %0d accounted of %0d", j, free_rows, queued, value,
                   CFG.ob_cells));
    end
    result_line(result, $sformatf("rewrites=%0d rewrites_with_cells_waiting=%0d most_waiting=%0d mcast_cells=%0d copies=%0d",
                                  rewrites, rewrites_waiting, waiting_max, tb_mc_count(MC_CELLS),
                                  tb_mc_count(MC_COPIES_DELIVERED)));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_input(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Groups of every fan-out from 2 to P, each used by +cells cells from random
  // ports, with unicast behind. The egress count of copies by fan-out must be
  // the fan-out times the cells of its group.
  int fanout_copies[P+1];  // copies that left, by the fan-out of their cell

  task automatic test_mcast_fanout(test_result result);
    int expected[DROP_REASONS];
    int first = 300;
    int cells;
    int wrong = 0;
    if (!$value$plusargs("cells=%d", cells)) cells = 3;
    wait_slots(MC_CLEAR_SLOTS);
    for (int f = 2; f <= P; f++) begin
      tb_mc_random_map(first + f, f, -1);
      mc_program(first + f);
      result.check(mc_fanout(first + f) == f, $sformatf("group %0d has %0d ports, wanted %0d", first + f,
                                                        mc_fanout(first + f), f));
    end
    for (int f = 0; f <= P; f++) fanout_copies[f] = 0;

    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'h2);
    tb_set_class_map(2);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.2);
    for (int k = 0; k < cells; k++)
      for (int f = 2; f <= P; f++) begin
        void'(tb_send_mcast(tb_random(P), first + f, (f + k) % 2));
        wait_slots(f > N ? 2 : 1);
      end
    while (tb_mc_line_cells(-1) > 0) wait_slots(8);
    drain(2000);

    for (int f = 0; f <= P; f++)
      if (fanout_copies[f] != (f >= 2 ? f * cells : 0)) begin
        wrong++;
        if (wrong <= 8)
          $display("fan-out %0d: %0d copies left, expected %0d", f, fanout_copies[f], f >= 2 ? f * cells : 0);
      end
    result.check(wrong == 0, $sformatf("%0d fan-outs left the wrong number of copies", wrong));
    result.check(tb_mc_count(MC_CELLS) == cells * (P - 1), $sformatf(
                 "%0d multicast cells accepted of %0d sent", tb_mc_count(MC_CELLS), cells * (P - 1)));
    result_line(result, $sformatf("fanouts=2..%0d cells_per_group=%0d mcast_cells=%0d copies=%0d", P, cells,
                                  tb_mc_count(MC_CELLS), tb_mc_count(MC_COPIES_DELIVERED)));
    mc_check_copies(result, 0);
    mc_check_reorder(result);
    mc_check_om_input(result);
    mc_check_om_empty(result);
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic run_mcast_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      "mcast_replicate": test_mcast_replicate(result);
      "mcast_order": test_mcast_order(result);
      "mcast_im_burst": test_mcast_im_burst(result);
      "mcast_sparse": test_mcast_sparse(result);
      "mcast_overload": test_mcast_overload(result);
      "mcast_direct_mask": test_mcast_direct_mask(result);
      "mcast_xoff": test_mcast_xoff(result);
      "mcast_xoff_queue": test_mcast_xoff_queue(result);
      "mcast_admission": test_mcast_admission(result);
      "mcast_rewrite": test_mcast_rewrite(result);
      "mcast_table_access": test_mcast_table_access(result);
      "mcast_mix": test_mcast_mix(result);
      "mcast_all_groups": test_mcast_all_groups(result);
      "mcast_stamp_wrap": test_mcast_stamp_wrap(result);
      "mcast_rewrite_load": test_mcast_rewrite_load(result);
      "mcast_fanout": test_mcast_fanout(result);
      default: found = 1'b0;
    endcase
  endtask
