  // ---------------------------------------------------------------- ONE EGRESS PORT
  localparam int EG_STATUS_FROM_STALLS = 'h4;  // STATUS is the word after STALLS
  localparam int STALL_SLOTS_LONG = 40;

  // AXI4-Stream rules on one port, with the cells it completes in order
  int line_port = -1;
  int line_beat;
  int line_cell;
  bit line_held;
  longint line_held_from;
  logic [BEAT_W-1:0] line_data;
  logic [7:0] line_user;
  logic line_last;
  int line_errors = 0;
  int line_ids[$];  // cell numbers from beat 0
  longint apb_end_cycle;  // last cycle in which pready ended an access

  function automatic void line_error(string what);
    line_errors++;
    if (line_errors <= 10)
      $display("ERROR cycle %0d slot %0d: port %0d %s", cycle, dut_slot(cycle), line_port, what);
  endfunction

  always @(posedge clk) begin
    if (psel && penable && pready) apb_end_cycle = cycle;
    if (line_port >= 0 && !in_reset) begin
      if (line_held && !m_tvalid[line_port])
        line_error($sformatf("lowered tvalid with beat %0d not taken, offered since cycle %0d", line_beat,
                             line_held_from));
      else if (line_held && (m_tdata[line_port] != line_data || m_tuser[line_port] != line_user ||
                             m_tlast[line_port] != line_last))
        line_error($sformatf("changed beat %0d before tready, offered since cycle %0d", line_beat, line_held_from));
      if (m_tvalid[line_port] && m_tready[line_port]) begin
        if (line_beat == 0) line_cell = int'(m_tdata[line_port][159:128]);
        if (m_tlast[line_port] != (line_beat == 3))
          line_error($sformatf("tlast %0d on beat %0d of cell %0d", m_tlast[line_port], line_beat, line_cell));
        if (line_beat == 3) begin
          line_ids.push_back(line_cell);
          line_beat = 0;
        end else begin
          line_beat++;
        end
      end
      if (m_tvalid[line_port] && !m_tready[line_port] && !line_held) line_held_from = cycle;
      line_held = m_tvalid[line_port] && !m_tready[line_port];
      line_data = m_tdata[line_port];
      line_user = m_tuser[line_port];
      line_last = m_tlast[line_port];
    end
  end

  function automatic void line_watch(int port);
    line_port = port;
    line_beat = 0;
    line_held = 1'b0;
    line_ids.delete();
  endfunction

  function automatic bit line_has(int id);
    foreach (line_ids[k]) if (line_ids[k] == id) return 1'b1;
    return 1'b0;
  endfunction

  // The line card of the port takes the first beats of the next cell and then
  // holds tready low. Returns once the next beat waits on tready.
  task automatic line_take(test_result result, int port, int beats);
    int taken = 0;
    stalled_ports[port] = beats == 0;
    for (int t = 0; t < 4 * 200; t++) begin
      @(negedge clk);
      if (m_tvalid[port] && m_tready[port]) taken++;
      stalled_ports[port] = taken >= beats;
      if (taken >= beats && m_tvalid[port] && !m_tready[port]) break;
    end
    result.check(taken == beats && m_tvalid[port] && !m_tready[port], $sformatf(
                 "port %0d: %0d beats taken, %0d wanted, then tvalid %0d", port, taken, beats, m_tvalid[port]));
  endtask

  function automatic logic [23:0] eg_status_addr(int port);
    return fx_addr(FX_EG_STALLS, port) + 24'(EG_STATUS_FROM_STALLS);
  endfunction

  task automatic check_stall(test_result result, string what, int port, bit stalled, int stalls, int drops);
    logic [31:0] status;
    logic [31:0] seen_stalls;
    logic [31:0] seen_drops;
    fx_rd(eg_status_addr(port), status);
    fx_rd(fx_addr(FX_EG_STALLS, port), seen_stalls);
    fx_rd(fr_addr(FR_EG_STALL_DROPS, port), seen_drops);
    result.check(status[0] == stalled && seen_stalls == stalls && seen_drops == drops, $sformatf(
                 "%s, slot %0d: port %0d STATUS %08x STALLS %0d STALL_DROPS %0d, expected stalled %0d, %0d, %0d",
                 what, dut_slot(cycle), port, status, seen_stalls, seen_drops, stalled, stalls, drops));
  endtask

  // A write to STALL_SLOTS in the next slot. Returns the slot of the write
  // and the slot from whose phase 0 it is in force, the first after pready.
  task automatic write_stall_slots(int slots, output int written, output int in_force);
    fx_write_in_slot(fx_addr(FX_STALL_SLOTS, 0), 32'(slots), dut_slot(cycle) + 1, written);
    in_force = (dut_slot(apb_end_cycle) + 1) & 32'hffff;
  endtask

  // STATUS bit 0 of the port read in phase 0 of each slot from the one given
  task automatic status_slots(test_result result, string what, int port, int first, int slots, bit stalled);
    logic [23:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    int value_slots[$];
    for (int k = 0; k < slots; k++) addrs.push_back(eg_status_addr(port));
    fx_read_slots(addrs, first, values, errors, value_slots);
    result.check(value_slots[0] == first, $sformatf("%s: first STATUS read in slot %0d, wanted slot %0d", what,
                                                    value_slots[0], first));
    foreach (values[k])
      if (values[k][0] != stalled) begin
        result.check(1'b0, $sformatf("%s: port %0d STATUS reads %0d in slot %0d, expected %0d", what, port,
                                     values[k][0], value_slots[k], stalled));
        break;
      end
  endtask

  task automatic wait_cells(int cells, int limit);
    for (int t = 0; t < limit && line_ids.size() < cells; t++) wait_slots(1);
  endtask

  // ---------------------------------------------------------------- STALL LIMIT LOWERED
  // A port waits on tready under STALL_SLOTS 40. After 12 slots of waiting
  // the limit drops below the wait, and the port must be declared stalled in
  // the first slot of the new limit, once. The second port goes through a
  // spell with detection off before the limit is lowered.
  task automatic stall_phase(test_result result, int port, bit detection_off, ref int lost);
    int src = (port + N + 1) % P;
    int first;
    int kept[$];
    int dropped[$];
    int start;
    int written;
    int in_force;
    longint held;
    string what;

    what = $sformatf("port %0d", port);
    line_watch(port);
    fx_wr(fx_addr(FX_STALL_SLOTS, 0), STALL_SLOTS_LONG);
    first = tb_send_cell(src, port, 0, FAULT_NONE);
    kept.push_back(first);
    line_take(result, port, 0);
    held = cycle;
    fx_calibrate_slot(result);
    start = dut_slot(held);

    fx_wait_slot(start + 12);
    check_stall(result, {what, " before the limit is lowered"}, port, 1'b0, 0, 0);
    if (detection_off) begin
      write_stall_slots(0, written, in_force);
      status_slots(result, {what, " with detection off"}, port, in_force, 20, 1'b0);
      kept.push_back(tb_send_cell(src, port, 0, FAULT_NONE));
      wait_slots(30);
      check_stall(result, {what, " held with detection off"}, port, 1'b0, 0, 0);
    end

    write_stall_slots(2, written, in_force);
    $display("RESULT name=%s figure=stall_lowered port=%0d wait_from=%0d written=%0d in_force=%0d", result.name,
             port, start, written, in_force);
    status_slots(result, {what, " from the lowered limit"}, port, in_force, 9, 1'b1);
    check_stall(result, {what, " nine slots into the lowered limit"}, port, 1'b1, 1, 0);

    // cells that reach the stalled port are dropped
    for (int k = 0; k < 3; k++) dropped.push_back(tb_send_cell((src + (k + 1) * (N + 1)) % P, port, 0, FAULT_NONE));
    wait_slots(40);
    check_stall(result, {what, " after three cells reached it stalled"}, port, 1'b1, 1, 3);
    result.check(line_ids.size() == 0, $sformatf("%s sent %0d cells while held", what, line_ids.size()));

    // the held cells leave once tready rises
    stalled_ports[port] = 1'b0;
    wait_cells(kept.size(), 40);
    check_stall(result, {what, " after the release"}, port, 1'b0, 1, 3);
    foreach (kept[k])
      result.check(k < line_ids.size() && line_ids[k] == kept[k], $sformatf(
                   "%s: kept cell %0d of %0d not sent in order after the release", what, k + 1, kept.size()));
    foreach (dropped[k])
      result.check(!line_has(dropped[k]), $sformatf("%s sent cell %0d, which reached it stalled", what, dropped[k]));
    lost += dropped.size();

    // the port works again, and the flows of the dropped cells go on
    void'(tb_send_cell(src, port, 0, FAULT_NONE));
    for (int k = 0; k < 3; k++) void'(tb_send_cell((src + (k + 1) * (N + 1)) % P, port, 0, FAULT_NONE));
    wait_cells(kept.size() + 4, 60);
    result.check(line_ids.size() == kept.size() + 4, $sformatf(
                 "%s sent %0d of %0d cells after the stall ended", what, line_ids.size() - kept.size(), 4));
    check_stall(result, {what, " at the end"}, port, 1'b0, 1, 3);
  endtask

  task automatic test_stall_limit_lowered(test_result result, ref int expected[DROP_REASONS]);
    int lost = 0;
    int missing;
    ready_mode = 2;
    stalled_ports = '0;
    stall_phase(result, (K - 1) * N + 1, 1'b0, lost);
    stall_phase(result, N + N / 2, 1'b1, lost);
    drain();
    missing = tb_close_flows();
    result.check(missing == 0 && tb_count(COUNT_LOST) == lost, $sformatf(
                 "%0d cells lost and %0d never left, %0d dropped at stalled ports", tb_count(COUNT_LOST), missing, lost));
  endtask

  // ---------------------------------------------------------------- OM RESTART WITH A CELL ON THE LINE
  // Three cells to one port of the OM. The line card takes the first b beats
  // of the first cell and holds tready, so the port is declared stalled, the
  // second cell stays in its slot and the third is dropped. The OM is then
  // restarted and tready rises after the restart. The begun cell must keep
  // tvalid and its beat through the restart and then finish whole, and the
  // second is lost in the reset.
  task automatic test_om_restart_line_hold(test_result result, ref int expected[DROP_REASONS]);
    int om = K / 2;
    int beats[4] = '{1, 2, 3, 0};
    int lost = 0;
    int missing;
    logic [31:0] value;
    bit values[$];
    int value_slots[$];

    ready_mode = 2;
    stalled_ports = '0;
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    fx_wr(fx_addr(FX_STALL_SLOTS, 0), 2);

    for (int round = 0; round < 4; round++) begin
      int b;
      int port;
      int src;
      int ids[3];
      int written;
      int done;
      int sent_before[$];
      string what;

      b = beats[round];
      port = om * N + round % N;
      src = ((om + 1 + round) % K) * N + (round + 1) % N;
      done = -1;
      what = $sformatf("b = %0d, port %0d", b, port);
      line_watch(port);
      stalled_ports[port] = b == 0;
      for (int k = 0; k < 3; k++) ids[k] = tb_send_cell(src, port, 0, FAULT_NONE);
      line_take(result, port, b);
      if (round == 0) fx_calibrate_slot(result);
      wait_slots(40);
      check_stall(result, {what, ", before the restart"}, port, 1'b1, 1, 1);

      // restart, and tready up in the slot the restart is seen done
      fx_write_in_slot(fr_addr(FR_RESTART_OM, 0), 32'h1 << om, dut_slot(cycle) + 1, written);
      for (int t = 0; t < 200 && done < 0; t++) begin
        fx_read_each_slot(fr_addr(FR_RESTART_OM, 0), 32'h1 << om, 1, values, value_slots);
        if (!values[0]) done = value_slots[0];
      end
      stalled_ports[port] = 1'b0;
      result.check(done >= 0, $sformatf("%s: RESTART_OM never read 0 after the write in slot %0d", what, written));
      $display("RESULT name=%s figure=om_restart_line_hold beats=%0d port=%0d restart=%0d done=%0d", result.name, b,
               port, written, done);
      for (int l = 0; l < N; l++) out_base[om*N+l] = tb_port_out(om * N + l);
      wait_slots(16);
      fx_restart_done(result, what, FR_RESTART_OM, FR_OM_ACTIVE, om);

      // the begun cell first and whole, counted after the reset, and the two behind it lost
      result.check(line_ids.size() == 1 && line_ids[0] == ids[0], $sformatf(
                   "%s: %0d cells finished after the restart, the begun one %0sfirst", what, line_ids.size(),
                   line_ids.size() > 0 && line_ids[0] == ids[0] ? "" : "not "));
      result.check(!line_has(ids[1]), $sformatf("%s: the cell waiting behind the line left after the restart", what));
      result.check(!line_has(ids[2]), $sformatf("%s: the cell dropped while stalled left", what));
      lost += 2;
      check_stall(result, {what, ", after the restart"}, port, 1'b0, 0, 0);
      fx_rd(24'(tb_reg(REG_EGRESS_CELLS, port)), value);
      result.check(value == 1, $sformatf("%s: egress CELLS reads %0d after the restart, expected 1", what, value));

      // every port of the OM takes cells again
      for (int l = 0; l < N; l++) begin
        int dest = om * N + l;
        sent_before.push_back(tb_port_out(dest));
        void'(tb_send_cell(dest == port ? src : (src + l) % P, dest, 0, FAULT_NONE));
        void'(tb_send_cell((dest + N) % P, dest, 0, FAULT_NONE));
      end
      for (int t = 0; t < 100; t++) begin
        bit all;
        all = 1'b1;
        wait_slots(1);
        for (int l = 0; l < N; l++) if (tb_port_out(om * N + l) < sent_before[l] + 2) all = 1'b0;
        if (all) break;
      end
      for (int l = 0; l < N; l++)
        result.check(tb_port_out(om * N + l) == sent_before[l] + 2, $sformatf(
                     "%s: port %0d sent %0d of 2 cells after the restart", what, om * N + l,
                     tb_port_out(om * N + l) - sent_before[l]));
    end

    // no cell was queued toward the OM or refused while it was out
    for (int i = 0; i < K; i++) begin
      fx_rd(fr_addr(FR_IB_OM_DROPS, i), value);
      result.check(value == 0, $sformatf("IM %0d OM_DROPS reads %0d", i, value));
    end
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    drain();
    missing = tb_close_flows();
    result.check(missing == 0 && tb_count(COUNT_LOST) == lost, $sformatf(
                 "%0d cells lost and %0d never left, %0d lost by stalls and restarts", tb_count(COUNT_LOST), missing,
                 lost));
    // the stall drops were counted before the resets cleared them
    expected[DROP_LOST] = -lost;
  endtask

  task automatic run_port_tests(string name, test_result result);
    int expected[DROP_REASONS];
    no_drops(expected);
    fx_clear_wants();
    if (name == "stall_limit_lowered") test_stall_limit_lowered(result, expected);
    else test_om_restart_line_hold(result, expected);
    ready_mode = 0;
    stalled_ports = '0;
    result.check(line_errors == 0, $sformatf("%0d AXI4-Stream errors on the watched ports", line_errors));
    fx_finish(result, expected);
  endtask
