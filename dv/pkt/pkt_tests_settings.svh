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
  // Two waits of one port on its line card. In the first, STALL_SLOTS is lowered from above
  // the wait to below it, with the pready_o of the write in a phase 0 cycle, so the new limit
  // is in force only four cycles later. In the second, STALL_SLOTS goes from 0 to below the
  // wait with pready_o in phase 3, so it is in force in the next cycle. Each wait must be
  // declared in exactly that phase 0 and once.
  //
  // A STATUS read with its setup phase two cycles after a pready_o samples stalled_o in the
  // cycle after its setup phase. After the phase 0 write that is the cycle before the limit
  // is in force, where stalled_o must still be low, and after the phase 3 write it is the
  // cycle after the declaration, where stalled_o must be high. In the first wait the next
  // STATUS read samples stalled_o no later than the following phase 0, so a declaration one
  // slot late is seen too.

  // Start the next write so that its pready_o falls in the given phase. A global register
  // answers in the first cycle of the access phase, two cycles after the one chosen here.
  task automatic align_write(int residue, int phase);
    do @(negedge clk); while (((cycle + 2 - longint'(residue) - longint'(phase)) % 4 + 4) % 4 != 0);
  endtask

  task automatic stall_wait(test_result result, int port, int source, output int id, output longint began);
    longint limit = cycle + 20000;
    held_low_ports[port] = 1'b1;
    id = pkt_send(source, port, 0, MAX_BYTES, FAULT_NONE);
    while (!m_tvalid[port] && cycle < limit) @(negedge clk);
    result.check(m_tvalid[port] == 1'b1, $sformatf("port %0d never offered the packet", port));
    began = cycle;
  endtask

  task automatic stall_limit_write(test_result result, int residue, int phase, logic [31:0] limit,
                                   output longint written, output longint in_force);
    align_write(residue, phase);
    write_reg(PKT_REG_STALL_SLOTS, 0, limit);
    written = cycle - 1;  // the cycle of pready_o
    in_force = written + 1;
    while (in_force % 4 != longint'(residue)) in_force++;
    result.check((written - longint'(residue)) % 4 == longint'(phase), $sformatf(
                 "STALL_SLOTS write ended in cycle %0d, phase %0d, expected phase %0d", written,
                 (written - longint'(residue)) % 4, phase));
  endtask

  task automatic test_stall_limit_lowered(test_result result);
    int source = 1;
    int port = P - 2;
    int first_limit = 100;  // above the first wait
    longint wait_slots = 60;
    int id;
    int second_id;
    int next_id;
    int residue;
    longint in_force;
    longint began;
    longint written;
    longint value;
    logic [31:0] status;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    learn_phase(result, residue);
    write_reg(PKT_REG_STALL_SLOTS, 0, 32'(first_limit));

    // first wait under a limit above it
    stall_wait(result, port, source, id, began);
    while (cycle < began + 4 * (wait_slots - 4)) @(posedge clk);
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 0, $sformatf("STALLS reads %0d after %0d slots with STALL_SLOTS %0d", value,
                                       (cycle - began) / 4, first_limit));
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b0, $sformatf("stalled after %0d slots with STALL_SLOTS %0d",
                                              (cycle - began) / 4, first_limit));

    // lowered below it, pready_o in phase 0
    while (cycle < began + 4 * wait_slots) @(posedge clk);
    stall_limit_write(result, residue, 0, 32'd2, written, in_force);
    $display("STALL_SLOTS lowered to 2 with pready_o in cycle %0d, %0d slots into the wait, in force from cycle %0d",
             written, (written - began) / 4, in_force);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b0, $sformatf(
                 "STATUS %08x read from cycle %0d, stalled before the lowered limit is in force in cycle %0d",
                 status, written + 2, in_force));
    while (cycle < in_force) @(negedge clk);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b1, $sformatf(
                 "STATUS %08x read from cycle %0d, not stalled in the first phase 0 under the lowered limit",
                 status, cycle - 4));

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
    result.check(value == 1, $sformatf("STALLS reads %0d after the first wait, expected 1", value));

    // second wait under no limit, then a limit below it with pready_o in phase 3
    write_reg(PKT_REG_STALL_SLOTS, 0, 32'd0);
    stall_wait(result, port, source, second_id, began);
    while (cycle < began + 4 * (wait_slots / 2)) @(posedge clk);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b0, $sformatf("stalled after %0d slots with STALL_SLOTS 0",
                                              (cycle - began) / 4));
    stall_limit_write(result, residue, 3, 32'd3, written, in_force);
    $display("STALL_SLOTS set from 0 to 3 with pready_o in cycle %0d, %0d slots into the wait, in force from cycle %0d",
             written, (written - began) / 4, in_force);
    read_reg(PKT_REG_RA_STATUS, port, status);
    result.check(status[0] == 1'b1, $sformatf(
                 "STATUS %08x read from cycle %0d, not stalled in the first phase 0 under the limit set from 0",
                 status, written + 2));

    repeat (4 * 40) @(posedge clk);
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 2, $sformatf("STALLS reads %0d 40 slots into the second stall, expected 2", value));

    held_low_ports[port] = 1'b0;
    next_id = pkt_send(source, port, 0, 300, FAULT_NONE);
    wait_outcome(next_id, port);
    expect_outcome(result, second_id, 64'(1) << port, 0, "packet on the line when the port stalled again");
    expect_outcome(result, next_id, 64'(1) << port, 1, "packet after the second stall");
    result.check(pkt_port_aborted(port) == 2, $sformatf(
                 "%0d packets ended with the error bit at port %0d, expected 2", pkt_port_aborted(port), port));
    read_reassembly(port, RA_STALLS, value);
    result.check(value == 2, $sformatf("STALLS reads %0d at the end, expected 2", value));
    drain();
    finish(result, 1'b0);
  endtask

  // ---------------------------------------------------------------- CLASS MAP WRITES
  // Six packets of the largest size back to back from one port. The class is taken once per
  // packet, when the header of its first cell reaches the ingress port, so every packet must
  // leave whole in the class of the map in force at its first beat. CLASS_MAP is rewritten a
  // quarter, a half and three quarters through every packet, long after that point, and the
  // last write gives the traffic class the other class, so the packets alternate between the
  // classes. Each packet is queued only after the writes of the packet before it, so that the
  // scoreboard expects it in the class of that last write.
  task automatic test_class_map_write(test_result result);
    int source = 2;
    int dest = P - 1 - N;
    int tc = pkt_random(8);
    int beats = MAX_BYTES / KEEP_W;
    int ids[6];
    logic [7:0] maps[2];
    maps[0] = 8'(1) << tc;  // class 1
    maps[1] = 8'h0;
    pkt_keep_frames(1);
    set_class_map(maps[0]);
    repeat (8) @(posedge clk);

    ids[0] = pkt_send(source, dest, tc, MAX_BYTES, FAULT_NONE);
    for (int k = 0; k < 6; k++) begin
      logic [7:0] own = maps[k%2];
      logic [7:0] other = maps[(k+1)%2];
      wait_source_beats(source, ids[k], beats / 4);
      write_reg(PKT_REG_CLASS_MAP, 0, 32'(other));
      wait_source_beats(source, ids[k], beats / 2);
      write_reg(PKT_REG_CLASS_MAP, 0, 32'(own));
      wait_source_beats(source, ids[k], 3 * beats / 4);
      set_class_map(other);
      result.check(pkt_source_frame(source) == ids[k], $sformatf(
                   "CLASS_MAP writes of packet %0d not done by its last beat", k));
      if (k < 5) ids[k+1] = pkt_send(source, dest, tc, MAX_BYTES, FAULT_NONE);
    end
    for (int k = 0; k < 6; k++) wait_outcome(ids[k], dest);

    $display("tc %0d, CLASS_MAP %02x and %02x in turn at the first beats, rewritten three times in every packet",
             tc, maps[0], maps[1]);
    for (int k = 0; k < 6; k++)
      expect_outcome(result, ids[k], 64'(1) << dest, 1, $sformatf("packet %0d of tc %0d, class %0d", k, tc,
                                                                   1 - k % 2));
    result.check(pkt_port_out(dest) == 6, $sformatf("port %0d sent %0d packets, expected 6", dest,
                                                    pkt_port_out(dest)));
    expect_discards(result, 64'(1) << dest, RA_MISSING, 0);
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- MULTICAST MAP WRITE
  // Two multicast packets of the largest size to one group, one after the other. The map is taken
  // once per packet, at the ingress port's lookup of its first cell, one to four cycles after the
  // header beat, so a group rewritten 32 cycles after the first beat changes nothing for the
  // packet on the wire and applies to the next one. Each rewrite moves ports out of the map and
  // into it, and is made in two writes, so the map passes through a mix of both halves. The first
  // packet must leave whole on every port of the first map and the second on every port of the
  // second map, and no port of the third may see either. The timeout is shortened, so that a copy
  // held open by a missing tail shows before the counters are read.
  localparam int MAP_TIMEOUT = 16;

  task automatic mcast_rewrite_during(test_result result, int source, int group, int id,
                                      longint unsigned map, longint unsigned new_map);
    longint first;
    longint limit;
    wait_source_beats(source, id, 1);
    first = cycle;
    while (cycle < first + 32) @(posedge clk);
    write_reg(PKT_REG_MC_LOW, group, new_map[31:0]);
    write_reg(PKT_REG_MC_HIGH, group, new_map[63:32]);
    result.check(pkt_source_frame(source) == id, $sformatf(
                 "group %0d rewrite not done by the last beat of frame %0d", group, id));
    limit = cycle + 20000;
    while (pkt_frame_state(id) == 0 && cycle < limit) @(posedge clk);
    result.check(pkt_frame_state(id) == 1, $sformatf("multicast frame %0d not accepted at ingress", id));
    pkt_mc_set_map(group, int'(new_map[31:0]), int'(new_map[63:32]));
    $display("group %0d rewritten from %016x to %016x, first beat of frame %0d in cycle %0d", group, map,
             new_map, id, first);
  endtask

  task automatic test_mcast_map_write(test_result result);
    int source = 4;
    int group = 37;
    longint unsigned maps[3];
    int ids[2];
    maps[0] = P == 16 ? 64'hdf21 : 64'hdf21_3c5a_9e07_41b6;
    maps[1] = P == 16 ? 64'h7f4f : 64'h7f4f_a5c3_1e70_c2b5;
    maps[2] = P == 16 ? 64'ha0b1 : 64'ha0b1_5a3c_e18f_3d4a;
    set_class_map(8'b1010_1010);
    pkt_keep_frames(1);
    for (int p = 0; p < P; p++) write_reg(PKT_REG_RA_TIMEOUT, p, 32'(MAP_TIMEOUT));
    write_group(group, maps[0]);

    for (int k = 0; k < 2; k++) begin
      ids[k] = pkt_send_mcast(source, group, 0, MAX_BYTES);
      mcast_rewrite_during(result, source, group, ids[k], maps[k], maps[k+1]);
    end

    for (int k = 0; k < 2; k++) for (int p = 0; p < P; p++) if (maps[k][p]) wait_outcome(ids[k], p);
    repeat (4 * (16 * (MAP_TIMEOUT + 1) + 128)) @(posedge clk);
    expect_outcome(result, ids[0], maps[0], 1, "multicast packet under the first map");
    expect_outcome(result, ids[1], maps[1], 1, "multicast packet under the second map");
    for (int p = 0; p < P; p++) begin
      int want = int'(maps[0][p]) + int'(maps[1][p]);
      result.check(pkt_port_out(p) == want, $sformatf(
                   "port %0d sent %0d packets, expected %0d (maps %0d %0d %0d)", p, pkt_port_out(p), want,
                   maps[0][p], maps[1][p], maps[2][p]));
    end
    expect_discards(result, maps[0] | maps[1] | maps[2], RA_TIMEOUT, 0);
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- SETTINGS NEAR THE FIRST BEAT
  // CLASS_MAP is in force from the first phase 0 after its pready_o, and a group write for
  // lookups from the cycle before its pready_o.
  localparam int SWEEP_BYTES = 4 * PAYLOAD_BYTES + 1;  // five cells, the last of one byte
  localparam int SWEEP_LAST = 12;  // first cell looked up by then in an idle fabric

  // One offset of a sweep: the new setting when in force by the first beat, and after it the old
  // one from the first offset that kept it on and at SWEEP_LAST
  task automatic sweep_verdict(test_result result, string what, int offset, bit took_new,
                               inout bit kept_old, inout int cut_off);
    if (offset <= 0)
      result.check(took_new, $sformatf("%0s in force %0d cycles before the first beat: the old setting applied",
                                       what, -offset));
    else if (took_new)
      result.check(!kept_old && offset < SWEEP_LAST, $sformatf(
                   "%0s in force %0d cycles after the first beat applied %0s", what, offset,
                   kept_old ? "after an earlier offset kept the old setting" :
                   "although the first cell is looked up by then"));
    if (took_new) cut_off = offset;
    else kept_old = 1'b1;
  endtask

  // Takes the queued frame's first beat in cycle `first` and ends one register write with
  // pready_o in cycle `ready`. The access starts `answer` cycles before its pready_o.
  task automatic beat_and_write(test_result result, int source, longint first, reg_e which,
                                int index, logic [31:0] value, longint ready, int answer);
    longint taken = -1;
    longint written = -1;
    fork
      begin
        while (cycle < first - 1) @(negedge clk);
        sources_on = 1'b1;
        @(negedge clk);
        if (s_tvalid[source] && s_tready[source]) taken = cycle;
      end
      begin
        while (cycle < ready - longint'(answer)) @(negedge clk);
        write_reg(which, index, value);
        written = cycle - 1;
      end
    join
    result.check(taken == first, $sformatf("port %0d did not take a first beat in cycle %0d", source,
                                           first));
    result.check(written == ready, $sformatf("write ended in cycle %0d, planned for cycle %0d", written,
                                             ready));
  endtask

  // Packets leaving every port until the one sent has left whole on every port of either map,
  // and 400 cycles more. Gives the ports where it left whole, the ports that sent anything
  // else and the class bit of the first beat at each port.
  task automatic watch_egress(int id, longint unsigned map, longint unsigned other_map,
                              output longint unsigned whole, output longint unsigned other,
                              output logic [P-1:0] classes);
    int beats[P];
    bit ours[P];
    longint done = -1;
    longint limit = cycle + 20000;
    whole = 0;
    other = 0;
    classes = '0;
    for (int p = 0; p < P; p++) beats[p] = 0;
    while (cycle < limit && (done < 0 || cycle < done + 400)) begin
      @(negedge clk);
      for (int p = 0; p < P; p++)
        if (m_tvalid[p] && m_tready[p]) begin
          if (beats[p] == 0) begin
            ours[p] = int'(m_tdata[p][15:0]) == (id & 'hffff);  // bytes 0 and 1 carry the id
            classes[p] = m_tuser[p][6];
          end
          beats[p]++;
          if (m_tlast[p]) begin
            if (ours[p] && beats[p] == (SWEEP_BYTES + KEEP_W - 1) / KEEP_W && !m_tuser[p][8])
              whole[p] = 1'b1;
            else other[p] = 1'b1;
            beats[p] = 0;
          end
        end
      if (done < 0 && ((map & ~whole) == 0 || (other_map & ~whole) == 0)) done = cycle;
    end
  endtask

  task automatic test_class_map_beat(test_result result);
    bit ahead = $test$plusargs("ahead");
    int source = pkt_random(P);
    int dest = (source + 1 + pkt_random(P - 1)) % P;
    int tc = pkt_random(8);
    longint unsigned port = 64'(1) << dest;
    logic [7:0] map = 8'b1010_1010;
    logic [7:0] next_map;
    longint first;
    longint unsigned whole;
    longint unsigned other;
    logic [P-1:0] classes;
    bit took_new;
    bit kept_old = 1'b0;
    int cut_off = 0;  // last offset that took the new map
    int residue;
    int id;
    set_class_map(map);
    pkt_keep_frames(1);
    learn_phase(result, residue);

    for (int offset = ahead ? -3 : 1; offset <= (ahead ? 0 : SWEEP_LAST); offset++) begin
      next_map = map ^ (8'(1) << tc);
      first = cycle + 16;
      while ((first + longint'(offset) - longint'(residue)) % 4 != 0) first++;

      sources_on = 1'b0;
      if (offset > 0) pkt_set_class_map(int'(map));
      else pkt_set_class_map(int'(next_map));
      id = pkt_send(source, dest, tc, SWEEP_BYTES, FAULT_NONE);
      if (offset > 0) pkt_frame_either(id, int'(next_map), 0, 0);
      beat_and_write(result, source, first, PKT_REG_CLASS_MAP, 0, 32'(next_map),
                     first + longint'(offset) - 1, 2);
      watch_egress(id, port, port, whole, other, classes);
      took_new = classes[dest] == next_map[tc];

      $display("CLASS_MAP %02x to %02x in force from cycle %0d, first beat in cycle %0d, class %0d (%0s map)",
               map, next_map, first + longint'(offset), first, classes[dest], took_new ? "new" : "old");
      result.check(whole == port && other == 0, $sformatf(
                   "CLASS_MAP %02x to %02x in force %0d cycles after the first beat in cycle %0d: port %0d sent the packet of tc %0d %0s, other packets on %016x",
                   map, next_map, offset, first, dest, tc, whole == port ? "whole" : "not whole", other));
      sweep_verdict(result, $sformatf("CLASS_MAP (class %0d, new map gives %0d)", classes[dest],
                                      next_map[tc]), offset, took_new, kept_old, cut_off);
      expect_outcome(result, id, port, 1, $sformatf("CLASS_MAP in force %0d cycles after the first beat",
                                                     offset));
      map = next_map;
    end

    if (!ahead) $display("CLASS_MAP cut-off: a write in force up to %0d cycles after the first beat applied",
                         cut_off);
    pkt_set_class_map(int'(map));
    drain();
    finish(result);
  endtask

  task automatic test_mcast_map_beat(test_result result);
    bit ahead = $test$plusargs("ahead");
    int source = pkt_random(P);
    int group = pkt_random(1024);
    int tc = pkt_random(8);
    logic [7:0] class_map = 8'b1010_1010;
    longint unsigned maps[2];
    longint unsigned old_map;
    longint unsigned new_map;
    longint first;
    longint unsigned whole;
    longint unsigned other;
    logic [P-1:0] classes;
    bit took_new;
    bit kept_old = 1'b0;
    int cut_off = 0;  // last offset that took the new map
    int current = 0;
    int id;
    int phase = pkt_random(4);
    maps[0] = P == 16 ? 64'hdf21 : 64'h3c5a_a5c3_9e07_df21;  // high words equal, so one write
    maps[1] = P == 16 ? 64'h7f4f : 64'h3c5a_a5c3_41b6_7f4f;
    set_class_map(class_map);
    pkt_keep_frames(1);
    write_group(group, maps[0]);

    // Every first beat falls in one slot phase, so the lookup follows it by a fixed number of
    // cycles and the new map stops applying from one offset on.
    for (int offset = ahead ? -3 : 1; offset <= (ahead ? 0 : SWEEP_LAST); offset++) begin
      old_map = maps[current];
      new_map = maps[1-current];
      first = cycle + 16;
      while (first % 4 != longint'(phase)) first++;

      sources_on = 1'b0;
      if (offset > 0) pkt_mc_set_map(group, int'(old_map[31:0]), int'(old_map[63:32]));
      else pkt_mc_set_map(group, int'(new_map[31:0]), int'(new_map[63:32]));
      id = pkt_send_mcast(source, group, tc, SWEEP_BYTES);
      if (offset > 0) pkt_frame_either(id, int'(class_map), int'(new_map[31:0]), int'(new_map[63:32]));
      beat_and_write(result, source, first, PKT_REG_MC_LOW, group, new_map[31:0],
                     first + longint'(offset) + 1, 4);
      watch_egress(id, old_map, new_map, whole, other, classes);
      took_new = whole == new_map;

      $display("group %0d from %016x to %016x in force from cycle %0d, first beat in cycle %0d, whole on %016x (%0s map)",
               group, old_map, new_map, first + longint'(offset), first, whole, took_new ? "new" : "old");
      result.check((took_new || whole == old_map) && other == 0, $sformatf(
                   "group %0d from %016x to %016x in force %0d cycles after the first beat in cycle %0d: packet whole on %016x, other packets on %016x, expected whole on one map only",
                   group, old_map, new_map, offset, first, whole, other));
      sweep_verdict(result, $sformatf("group (whole on %016x, new map %016x)", whole, new_map),
                    offset, took_new, kept_old, cut_off);
      for (int p = 0; p < P; p++)
        if (whole[p])
          result.check(classes[p] == class_map[tc], $sformatf(
                       "port %0d sent the packet of tc %0d in class %0d, expected %0d", p, tc, classes[p],
                       class_map[tc]));
      expect_outcome(result, id, took_new ? new_map : old_map, 1, $sformatf(
                     "group in force %0d cycles after the first beat", offset));
      current = 1 - current;
    end

    if (!ahead) $display("group cut-off: a write in force up to %0d cycles after the first beat applied, first beats in cycles %0d mod 4",
                         cut_off, phase);
    pkt_mc_set_map(group, int'(maps[current][31:0]), int'(maps[current][63:32]));
    drain();
    finish(result);
  endtask

  // ---------------------------------------------------------------- APB READ DATA HELD
  // prdata_o holds a read's data from its pready_o cycle until the next access ends. Reads of
  // the packet area and of the core registers alternate, first with idle cycles after each
  // and then back to back, each setup phase in the cycle after the last pready_o. The APB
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

  typedef struct {
    logic [23:0] addr;
    logic [31:0] want;
    bit want_error;
    string what;
  } apb_read_t;

  function automatic apb_read_t expected_read(logic [23:0] addr, logic [31:0] want, bit want_error,
                                              string what);
    apb_read_t read;
    read.addr = addr;
    read.want = want;
    read.want_error = want_error;
    read.what = what;
    return read;
  endfunction

  // Reads with no idle cycle between them, as APB allows after pready_o
  task automatic back_to_back_reads(test_result result, apb_read_t reads[$]);
    @(negedge clk);
    foreach (reads[i]) begin
      int wait_cycles = 0;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = reads[i].addr;
      @(negedge clk);
      penable = 1'b1;
      #0.9;
      while (!pready && wait_cycles < 64) begin
        @(negedge clk);
        #0.9;
        wait_cycles++;
      end
      result.check(pready && pslverr == reads[i].want_error && prdata == reads[i].want, $sformatf(
                   "%s back to back: read %08x, pready %0d, pslverr %0d, expected %08x, pslverr %0d",
                   reads[i].what, prdata, pready, pslverr, reads[i].want, reads[i].want_error));
      @(negedge clk);
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic test_apb_hold(test_result result);
    logic [23:0] timeout = 24'(pkt_reg(PKT_REG_RA_TIMEOUT, 1));
    logic [23:0] partial = 24'(pkt_reg(PKT_REG_RA_PARTIAL_MAX, P - 1));
    logic [31:0] partial_reset = 32'(2 * K * ((MAX_BYTES + PAYLOAD_BYTES - 1) / PAYLOAD_BYTES));
    logic [23:0] id = 24'(pkt_reg(PKT_REG_ID, 0));
    int group = 5;
    longint unsigned map = P == 16 ? 64'h5a3c : 64'h5a3c_0f0f_c3a5_1e2d;
    apb_read_t reads[$];
    set_class_map(8'b1010_1010);
    for (int p = 0; p < P; p++) void'(pkt_send(p, (p * 3 + 1) % P, p % 2, 64 + pkt_random(512), FAULT_NONE));

    // idle cycles after each read
    hold_read(result, timeout, 32'h400, 1'b0, "reassembly TIMEOUT");
    hold_read(result, id, 32'h5253_4601, 1'b0, "ID");
    hold_read(result, partial, partial_reset, 1'b0, "reassembly PARTIAL_MAX");
    hold_read(result, 24'(pkt_reg(PKT_REG_CLASS_MAP, 0)), 32'haa, 1'b0, "CLASS_MAP");
    hold_read(result, 24'(pkt_segmenter_counter(0, SEG_PACKETS)), 32'h1, 1'b0, "segmenter PACKETS");
    hold_read(result, timeout + 24'h2, 32'h0, 1'b1, "unaligned packet address");
    hold_read(result, timeout, 32'h400, 1'b0, "reassembly TIMEOUT again");
    write_reg(PKT_REG_RA_TIMEOUT, 1, 32'h123);
    hold_read(result, timeout, 32'h123, 1'b0, "reassembly TIMEOUT after a write");

    // both sources and every answer time, back to back
    write_group(group, map);
    hold_read(result, 24'(pkt_reg(PKT_REG_MC_HIGH, group)), map[63:32], 1'b0, "group high word");
    reads.push_back(expected_read(timeout, 32'h123, 1'b0, "reassembly TIMEOUT"));
    reads.push_back(expected_read(id, 32'h5253_4601, 1'b0, "ID"));
    reads.push_back(expected_read(partial, partial_reset, 1'b0, "reassembly PARTIAL_MAX"));
    reads.push_back(expected_read(24'(pkt_reg(PKT_REG_MC_LOW, group)), map[31:0], 1'b0, "group low word"));
    reads.push_back(expected_read(timeout, 32'h123, 1'b0, "reassembly TIMEOUT"));
    reads.push_back(expected_read(24'(pkt_reg(PKT_REG_IB_PKT_DISCARDS, 0)), 32'h0, 1'b0, "IM 0 PKT_DISCARDS"));
    reads.push_back(expected_read(24'(pkt_reg(PKT_REG_RA_TIMEOUT, 0)), 32'h400, 1'b0, "reassembly TIMEOUT of port 0"));
    reads.push_back(expected_read(id + 24'h1, 32'h0, 1'b1, "unaligned global address"));
    reads.push_back(expected_read(24'(pkt_reg(PKT_REG_MC_HIGH, group)), map[63:32], 1'b0, "group high word"));
    reads.push_back(expected_read(timeout + 24'h2, 32'h0, 1'b1, "unaligned packet address"));
    reads.push_back(expected_read(24'h90_0000, 32'h0, 1'b1, "area 9"));
    reads.push_back(expected_read(partial, partial_reset, 1'b0, "reassembly PARTIAL_MAX"));
    back_to_back_reads(result, reads);
    hold_read(result, id, 32'h5253_4601, 1'b0, "ID after the reads back to back");

    drain();
    finish(result);
  endtask
