  // ---------------------------------------------------------------- SETTINGS HELPERS
  // Until the frame is on the wire at its source with at least the given beats taken
  task automatic wait_source_beats(int source, int id, int beats, int limit = 20000);
    longint deadline = cycle + longint'(limit);
    while (!(pkt_source_frame(source) == id && frame_beats[source] >= beats) && cycle < deadline)
      @(posedge clk);
  endtask

  // Cycles of phase 0 modulo 4, from four reads of SLOT with their setup phases nine cycles
  // apart. SLOT gives the slot of the cycle in which the access started, and the slot number
  // advances in phase 0.
  task automatic learn_phase(test_result result, output int residue);
    longint base = cycle + 8;
    longint start[4];
    longint slot[4];
    logic [31:0] value;
    for (int i = 0; i < 4; i++) begin
      while (cycle < base + longint'(9 * i)) @(negedge clk);
      start[i] = cycle + 1;
      read_reg(PKT_REG_SLOT, 0, value);
      slot[i] = longint'(value);
    end
    residue = -1;
    for (longint r = 0; r < 4; r++) begin
      bit fits = 1'b1;
      for (int i = 1; i < 4; i++)
        if (((start[i] - r) / 4 - (start[0] - r) / 4) % 65536 != ((slot[i] - slot[0]) & 64'hffff))
          fits = 1'b0;
      if (fits) residue = int'(r);
    end
    result.check(residue >= 0, $sformatf("SLOT read %0d %0d %0d %0d with the access started in cycles %0d %0d %0d %0d",
                                         slot[0], slot[1], slot[2], slot[3], start[0], start[1], start[2], start[3]));
  endtask

  // ---------------------------------------------------------------- STALL LIMIT LOWERED
  // A port waits on its line card under a STALL_SLOTS above the wait, and the limit is then
  // lowered below it. The wait must be declared a stall in the first phase 0 in which the new
  // limit is in force, and once only. STATUS is read with its setup phase in the cycle after
  // that phase 0, so it reads stalled_o no earlier than the cycle in which it must rise. The
  // packet on the line had its first cells stored before the stall and loses later ones, so it
  // ends with the error bit once the line card is back.
  task automatic test_stall_limit_lowered(test_result result);
    int source = 1;
    int port = P - 2;
    int first_limit = 100;  // above the wait
    longint wait_slots = 60;
    int id;
    int next_id;
    int residue;
    longint in_force;
    longint began;
    longint limit = cycle + 20000;
    longint written;
    longint value;
    logic [31:0] status;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    learn_phase(result, residue);
    write_reg(PKT_REG_STALL_SLOTS, 0, 32'(first_limit));

    held_low_ports[port] = 1'b1;
    id = pkt_send(source, port, 0, MAX_BYTES, FAULT_NONE);
    while (!m_tvalid[port] && cycle < limit) @(posedge clk);
    result.check(m_tvalid[port] == 1'b1, $sformatf("port %0d never offered the packet", port));
    began = cycle;

    // old limit not reached
    while (cycle < began + 4 * (wait_slots - 4)) @(posedge clk);
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 0, $sformatf("STALLS reads %0d after %0d slots with STALL_SLOTS %0d", value,
                                       (cycle - began) / 4, first_limit));
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b0, $sformatf("stalled after %0d slots with STALL_SLOTS %0d",
                                              (cycle - began) / 4, first_limit));

    // lowered below the running wait
    while (cycle < began + 4 * wait_slots) @(posedge clk);
    write_reg(PKT_REG_STALL_SLOTS, 0, 32'd2);
    written = cycle - 1;  // the cycle of pready_o
    in_force = written + 1;
    while (in_force % 4 != longint'(residue)) in_force++;
    $display("STALL_SLOTS lowered to 2 with pready_o in cycle %0d, %0d slots into the wait, in force from cycle %0d",
             written, (written - began) / 4, in_force);
    while (cycle < in_force) @(negedge clk);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b1, $sformatf(
                 "STATUS %08x read from cycle %0d, not stalled in the first phase 0 under the lowered limit",
                 status, in_force + 1));

    while (cycle < written + 4 * 12) @(posedge clk);
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 1, $sformatf("STALLS reads %0d 12 slots after the limit was lowered, expected 1",
                                       value));
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b1, $sformatf("STATUS %08x 12 slots after the limit was lowered", status));
    read_reassembly(port, RA_STALL_DISCARDS, value);
    result.check(value == 0, $sformatf("STALL_DISCARDS reads %0d, the packet had cells stored", value));
    read_reassembly(port, RA_ABORTED, value);
    result.check(value == 0, $sformatf("ABORTED reads %0d with the line card still holding", value));

    // once per wait
    repeat (4 * 40) @(posedge clk);
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 1, $sformatf("STALLS reads %0d 52 slots into the stall, expected 1", value));

    // line card back
    held_low_ports[port] = 1'b0;
    next_id = pkt_send(source, port, 0, 300, FAULT_NONE);
    wait_outcome(next_id, port);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b0, $sformatf("STATUS %08x after the line card took beats again", status));
    result.check(pkt_port_aborted(port) == 1, $sformatf(
                 "%0d packets ended with the error bit at port %0d, expected the one on the line",
                 pkt_port_aborted(port), port));
    expect_outcome(result, id, 64'(1) << port, 0, "packet on the line when the port stalled");
    expect_outcome(result, next_id, 64'(1) << port, 1, "packet after the stall");
    read_reassembly(port, RA_ABORTED, value);
    result.check(value == 1, $sformatf("ABORTED reads %0d, expected 1", value));
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 1, $sformatf("STALLS reads %0d at the end, expected 1", value));
    drain();
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- CLASS MAP WRITES
  // Six packets of the largest size back to back from one port, with CLASS_MAP written
  // twice in each, a quarter and three quarters through it. Every packet starts under a map
  // that gives its traffic class class 1, and the middle of every packet passes under one
  // that gives class 0. The class is taken at the first beat, so all six leave whole, in
  // order and in class 1. A packet that leaves in the other class has no flow in the
  // scoreboard.
  task automatic test_class_map_write(test_result result);
    int source = 2;
    int dest = P - 1 - N;
    int tc = pkt_random(8);
    int beats = MAX_BYTES / KEEP_W;
    int ids[6];
    logic [7:0] map = 8'(1) << tc;
    pkt_keep_frames(1);
    set_class_map(map);
    repeat (8) @(posedge clk);

    for (int k = 0; k < 6; k++) ids[k] = pkt_send(source, dest, tc, MAX_BYTES, FAULT_NONE);
    for (int k = 0; k < 6; k++) begin
      wait_source_beats(source, ids[k], beats / 4);
      write_reg(PKT_REG_CLASS_MAP, 0, 32'h0);
      wait_source_beats(source, ids[k], 3 * beats / 4);
      write_reg(PKT_REG_CLASS_MAP, 0, 32'(map));
      result.check(pkt_source_frame(source) == ids[k], $sformatf(
                   "CLASS_MAP writes of packet %0d not done by its last beat", k));
    end
    for (int k = 0; k < 6; k++) wait_outcome(ids[k], dest);

    $display("tc %0d, CLASS_MAP %02x at the first beats, 00 in the middle", tc, map);
    for (int k = 0; k < 6; k++)
      expect_outcome(result, ids[k], 64'(1) << dest, 1, $sformatf("packet %0d of tc %0d", k, tc));
    result.check(pkt_port_out(dest) == 6, $sformatf("port %0d sent %0d packets, expected 6", dest,
                                                    pkt_port_out(dest)));
    expect_discards(result, 64'(1) << dest, RA_MISSING, 0);
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- MULTICAST MAP WRITE
  // A multicast packet of the largest size whose group is rewritten 32 cycles after its first
  // beat, with ports leaving and joining the map. The group is read at the first beat, so the
  // packet leaves whole on every port of the old map and on no other. The timeout is
  // shortened, so that a copy held open by a missing tail would show before the counters are
  // read.
  localparam int MAP_TIMEOUT = 16;

  task automatic test_mcast_map_write(test_result result);
    int source = 4;
    int group = 37;
    longint unsigned old_map = P == 16 ? 64'hdf21 : 64'hdf21_3c5a_9e07_41b6;
    longint unsigned new_map = P == 16 ? 64'h7f4f : 64'h7f4f_a5c3_1e70_c2b5;
    longint first;
    int id;
    longint limit;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    for (int p = 0; p < P; p++) write_reg(PKT_REG_RA_TIMEOUT, p, 32'(MAP_TIMEOUT));
    write_group(group, old_map);

    id = pkt_send_mcast(source, group, 0, MAX_BYTES);
    wait_source_beats(source, id, 1);
    first = cycle;
    while (cycle < first + 32) @(posedge clk);
    write_reg(PKT_REG_MC_LOW, group, new_map[31:0]);
    write_reg(PKT_REG_MC_HIGH, group, new_map[63:32]);
    limit = cycle + 20000;
    while (pkt_frame_state(id) == 0 && cycle < limit) @(posedge clk);
    result.check(pkt_frame_state(id) == 1, "multicast packet not accepted at ingress");
    pkt_mc_set_map(group, int'(new_map[31:0]), int'(new_map[63:32]));
    $display("group %0d rewritten from %016x to %016x, first beat in cycle %0d", group, old_map, new_map,
             first);

    for (int p = 0; p < P; p++) if (old_map[p]) wait_outcome(id, p);
    repeat (4 * (16 * (MAP_TIMEOUT + 1) + 128)) @(posedge clk);
    expect_outcome(result, id, old_map, 1, "multicast packet under the old map");
    for (int p = 0; p < P; p++)
      result.check(pkt_port_out(p) == int'(old_map[p]), $sformatf(
                   "port %0d sent %0d packets, expected %0d (old map %0d, new map %0d)", p, pkt_port_out(p),
                   old_map[p], old_map[p], new_map[p]));
    expect_discards(result, old_map | new_map, RA_TIMEOUT, 0);
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- APB READ DATA HELD
  // prdata_o holds a read's data from its pready_o cycle until the next access ends. Reads of
  // the packet area and of the core registers alternate, with idle cycles after each. The APB
  // monitor checks the same rule in every test.
  task automatic hold_read(test_result result, logic [23:0] addr, logic [31:0] want, bit want_error,
                           string what);
    logic [31:0] value;
    bit error;
    int changed = 0;
    apb_access(1'b0, addr, 32'h0, value, error);
    result.check(error == want_error && value == want, $sformatf(
                 "%s: read %08x, pslverr %0d, expected %08x, pslverr %0d", what, value, error, want, want_error));
    for (int i = 0; i < 24; i++) begin
      @(negedge clk);
      if (prdata != value) changed++;
    end
    result.check(changed == 0, $sformatf("%s: prdata_o left %08x in %0d of 24 idle cycles", what, value,
                                         changed));
  endtask

  task automatic test_apb_hold(test_result result);
    logic [23:0] timeout = 24'(pkt_reg(PKT_REG_RA_TIMEOUT, 1));
    logic [23:0] partial = 24'(pkt_reg(PKT_REG_RA_PARTIAL_MAX, P - 1));
    logic [31:0] partial_reset = 32'(2 * K * ((MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES));
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) void'(pkt_send(p, (p * 3 + 1) % P, p % 2, 64 + pkt_random(512), FAULT_NONE));

    hold_read(result, timeout, 32'h400, 1'b0, "reassembly TIMEOUT");
    hold_read(result, 24'(pkt_reg(PKT_REG_ID, 0)), 32'h5253_4601, 1'b0, "ID");
    hold_read(result, partial, partial_reset, 1'b0, "reassembly PARTIAL_MAX");
    hold_read(result, 24'(pkt_reg(PKT_REG_CLASS_MAP, 0)), 32'haa, 1'b0, "CLASS_MAP");
    hold_read(result, 24'(pkt_segmenter_counter(0, SEG_PACKETS)), 32'h1, 1'b0, "segmenter PACKETS");
    hold_read(result, timeout + 24'h2, 32'h0, 1'b1, "unaligned packet address");
    hold_read(result, timeout, 32'h400, 1'b0, "reassembly TIMEOUT again");
    write_reg(PKT_REG_RA_TIMEOUT, 1, 32'h123);
    hold_read(result, timeout, 32'h123, 1'b0, "reassembly TIMEOUT after a write");

    drain();
    finish(result);
  endtask
