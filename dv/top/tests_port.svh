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
  longint line_ends[$];  // cycle of the last beat of each of them
  longint line_taken[$];  // cycles in which a beat was taken
  int line_offer_ids[$];  // cell numbers as beat 0 is first offered
  longint line_offers[$];  // cycle of that offer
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
      if (m_tvalid[line_port] && line_beat == 0 && !line_held) begin
        line_offer_ids.push_back(int'(m_tdata[line_port][159:128]));
        line_offers.push_back(cycle);
      end
      if (m_tvalid[line_port] && m_tready[line_port]) begin
        line_taken.push_back(cycle);
        if (line_beat == 0) line_cell = int'(m_tdata[line_port][159:128]);
        if (m_tlast[line_port] != (line_beat == 3))
          line_error($sformatf("tlast %0d on beat %0d of cell %0d", m_tlast[line_port], line_beat, line_cell));
        if (line_beat == 3) begin
          line_ids.push_back(line_cell);
          line_ends.push_back(cycle);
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
    line_ends.delete();
    line_taken.delete();
    line_offer_ids.delete();
    line_offers.delete();
  endfunction

  // Cycle in which beat 0 of the cell was first offered, or -1
  function automatic longint line_offered(int id);
    foreach (line_offer_ids[k]) if (line_offer_ids[k] == id) return line_offers[k];
    return -1;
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

  // STALL_SLOTS written in phase 0 of the slot given, then STATUS of the port
  // read once a slot from phase 2 of that slot on. The port samples such a
  // read in phase 3 or in the next phase 0, before a declaration made in that
  // phase 0 shows (stalled_o rises in the cycle after it), so the read of
  // slot s must see the port stalled exactly when it was declared in slot s
  // or earlier.
  task automatic stall_write_watch(test_result result, string what, int port, int limit, int first, int declared,
                                   int reads, output int written, output int in_force);
    longint end_cycle;
    int waited = 0;
    bit stalled_now;
    bit error;
    int slot;

    fx_align(first);
    written = dut_slot(cycle);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = fx_addr(FX_STALL_SLOTS, 0);
    pwdata = 32'(limit);
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 16) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    end_cycle = cycle;
    if (!pready || pslverr) monitor_error($sformatf("APB write of STALL_SLOTS %0d failed", limit));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    in_force = (dut_slot(end_cycle) + 1) & 32'hffff;
    result.check(written == (first & 32'hffff) && in_force == ((first + 1) & 32'hffff), $sformatf(
                 "%s: STALL_SLOTS %0d written in slot %0d and in force from %0d, planned %0d and %0d", what, limit,
                 written, in_force, first & 32'hffff, (first + 1) & 32'hffff));

    for (int k = 0; k < reads; k++) begin
      waited = 0;
      while (dut_phase(cycle) != 2 || slot_after(written + k, dut_slot(cycle)) > 0) @(negedge clk);
      slot = dut_slot(cycle);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = eg_status_addr(port);
      @(negedge clk);
      penable = 1'b1;
      #0.9;
      while (!pready && waited < 16) begin
        @(negedge clk);
        #0.9;
        waited++;
      end
      stalled_now = prdata[0];
      error = pslverr || !pready;
      @(negedge clk);
      psel = 1'b0;
      penable = 1'b0;
      result.check(!error && stalled_now == (slot_after(slot, declared) >= 0) && (k > 0 || slot == written),
                   $sformatf("%s: limit %0d in force from slot %0d, STATUS %0d in slot %0d (error %0d), %s %0d", what,
                             limit, in_force, stalled_now, slot, error, "declaration due in slot",
                             declared & 32'hffff));
    end
  endtask

  task automatic wait_cells(int cells, int limit);
    for (int t = 0; t < limit && line_ids.size() < cells; t++) wait_slots(1);
  endtask

  // First slot whose phase 0 falls in a wait that starts in the cycle given
  function automatic int first_phase0_slot(longint from);
    return dut_phase(from) == 0 ? dut_slot(from) : (dut_slot(from) + 1) & 32'hffff;
  endfunction

  // Cycle of phase 0 of a slot near the present one
  function automatic longint slot_cycle(int slot);
    return cycle - longint'(dut_phase(cycle)) + 4 * longint'(slot_after(slot, dut_slot(cycle)));
  endfunction

  // ---------------------------------------------------------------- STALL LIMIT LOWERED
  localparam int LOWER_BELOW = 0;  // 40 to 2 under a wait of 12 slots
  localparam int LOWER_FROM_ZERO = 1;  // 40 to 0, a spell with detection off, then 2
  localparam int LOWER_TO_TIMER = 2;  // 40 to the timer's value in the slot it takes force
  localparam int LOWER_ABOVE_TIMER = 3;  // 40 to one above it, so the wait reaches it a slot later

  // A port waits on tready under STALL_SLOTS 40. After 12 slots of waiting the
  // limit is lowered, and the port must be declared stalled in the slot the
  // rules give, once. The timer holds s - f in phase 0 of slot s, where f is
  // the first slot whose phase 0 falls in the wait.
  task automatic stall_phase(test_result result, int port, int mode, ref int lost);
    int src = (port + N + 1) % P;
    int first;
    int kept[$];
    int dropped[$];
    int start;
    int timer_from;
    int planned;
    int limit;
    int declared;
    int written;
    int in_force;
    int unused_written;
    int unused_in_force;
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
    timer_from = first_phase0_slot(held);

    fx_wait_slot(start + 12);
    check_stall(result, {what, " before the limit is lowered"}, port, 1'b0, 0, 0);
    if (mode == LOWER_FROM_ZERO) begin
      write_stall_slots(0, written, in_force);
      status_slots(result, {what, " with detection off"}, port, in_force, 20, 1'b0);
      kept.push_back(tb_send_cell(src, port, 0, FAULT_NONE));
      wait_slots(30);
      check_stall(result, {what, " held with detection off"}, port, 1'b0, 0, 0);
    end

    planned = (dut_slot(cycle) + 1) & 32'hffff;
    case (mode)
      LOWER_TO_TIMER: limit = slot_after(planned + 1, timer_from);
      LOWER_ABOVE_TIMER: limit = slot_after(planned + 1, timer_from) + 1;
      default: limit = 2;
    endcase
    declared = planned + 1 + (mode == LOWER_ABOVE_TIMER ? 1 : 0);
    stall_write_watch(result, {what, ", limit lowered"}, port, limit, planned, declared, 6, written, in_force);
    $display("RESULT name=%s figure=stall_lowered port=%0d mode=%0d wait_from=%0d timer_from=%0d limit=%0d %s",
             result.name, port, mode, start, timer_from, limit,
             $sformatf("written=%0d in_force=%0d declared=%0d", written, in_force, declared & 32'hffff));
    check_stall(result, {what, " six slots from the lowered limit"}, port, 1'b1, 1, 0);

    // the same wait is never declared again, not even by a limit set from 0
    if (mode == LOWER_BELOW) begin
      stall_write_watch(result, {what, ", limit 0 while declared"}, port, 0, dut_slot(cycle) + 1, declared, 3,
                        unused_written, unused_in_force);
      stall_write_watch(result, {what, ", limit 1 from 0 while declared"}, port, 1, dut_slot(cycle) + 1, declared,
                        3, unused_written, unused_in_force);
      check_stall(result, {what, " after the limit went to 0 and back"}, port, 1'b1, 1, 0);
    end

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
    stall_phase(result, (K - 1) * N + 1, LOWER_BELOW, lost);
    stall_phase(result, N + N / 2, LOWER_FROM_ZERO, lost);
    stall_phase(result, N - 1, LOWER_TO_TIMER, lost);
    stall_phase(result, (K / 2) * N + 2, LOWER_ABOVE_TIMER, lost);
    drain();
    missing = tb_close_flows();
    result.check(missing == 0 && tb_count(COUNT_LOST) == lost, $sformatf(
                 "%0d cells lost and %0d never left, %0d dropped at stalled ports", tb_count(COUNT_LOST), missing, lost));
  endtask

  // ---------------------------------------------------------------- OM RESTART WITH A CELL ON THE LINE
  // Three cells to one port of the OM. The line card takes the first b beats
  // of the first cell and holds tready, so the port is declared stalled, the
  // second cell waits in the port's other slot and the third is dropped. The
  // OM is then restarted. The begun cell must keep tvalid and its beat through
  // the restart and then finish whole. The second must not be offered in the
  // reset and must leave whole right after the first.
  //
  // In the first four rounds the line card holds tready until eight slots
  // after the reset, so the port must still be declared then, with no new
  // declaration counted. In the last four it takes one beat in the second
  // slot of the reset, which ends the stall. With b = 3 that beat ends the
  // cell, which is then not counted in CELLS. Otherwise the card holds again
  // under a limit of 40 while three later cells of the flow reach the port,
  // and both held cells must leave ahead of them.
  task automatic test_om_restart_line_hold(test_result result, ref int expected[DROP_REASONS]);
    int om = K / 2;
    int beats[4] = '{1, 2, 3, 0};
    int lost = 0;
    int missing;
    logic [31:0] value;

    ready_mode = 2;
    stalled_ports = '0;
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);

    for (int round = 0; round < 8; round++) begin
      int b;
      bit take_in_reset;
      int port;
      int src;
      int ids[3];
      int later[$];
      int written;
      int reset_slot;
      longint reset_first;
      longint reset_last;
      int in_reset_beats;
      int counted;
      int cells;
      longint second_offered;
      int sent_before[$];
      logic [23:0] addrs[$];
      logic [31:0] values[$];
      bit errors[$];
      int value_slots[$];
      string what;

      later.delete();
      sent_before.delete();
      addrs.delete();
      b = beats[round % 4];
      take_in_reset = round >= 4;
      port = om * N + round % N;
      src = ((om + 1 + round) % K) * N + (round + 1) % N;
      what = $sformatf("b = %0d, port %0d, %s", b, port, take_in_reset ? "taken in the reset" : "held past the reset");
      fx_wr(fx_addr(FX_STALL_SLOTS, 0), 2);
      line_watch(port);
      stalled_ports[port] = b == 0;
      for (int k = 0; k < 3; k++) ids[k] = tb_send_cell(src, port, 0, FAULT_NONE);
      line_take(result, port, b);
      if (round == 0) fx_calibrate_slot(result);
      wait_slots(40);
      check_stall(result, {what, ", before the restart"}, port, 1'b1, 1, 1);
      if (take_in_reset) fx_wr(fx_addr(FX_STALL_SLOTS, 0), STALL_SLOTS_LONG);

      // restart, and the two slots of the reset from MODULE_RESET
      fx_write_in_slot(fr_addr(FR_RESTART_OM, 0), 32'h1 << om, dut_slot(cycle) + 1, written);
      for (int k = 0; k < 100; k++) addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
      fx_read_until(addrs, 32'h1 << (16 + om), values, errors, value_slots);
      reset_slot = value_slots[$];
      result.check(values.size() >= 2 && values[$][16+om] && !errors[$], $sformatf(
                   "%s: MODULE_RESET never showed OM %0d in reset after the write in slot %0d", what, om, written));
      // rst_ni of the OM is low from phase 0 of the first slot to phase 0 of the third
      reset_first = slot_cycle(reset_slot);
      reset_last = reset_first + 8;

      if (take_in_reset) begin
        if (b < 3) line_take(result, port, 1);
        else stalled_ports[port] = 1'b0;
      end
      fx_wait_slot(reset_slot + 3);
      $display("RESULT name=%s figure=om_restart_line_hold beats=%0d port=%0d take_in_reset=%0d restart=%0d reset=%0d",
               result.name, b, port, take_in_reset, written, reset_slot);
      for (int l = 0; l < N; l++) out_base[om*N+l] = tb_port_out(om * N + l);
      fx_restart_done(result, what, FR_RESTART_OM, FR_OM_ACTIVE, om);

      if (!take_in_reset) begin
        // still declared after the reset, and the wait declared once
        fx_wait_slot(reset_slot + 10);
        result.check(line_ids.size() == 0 && line_taken.size() == b, $sformatf(
                     "%s: %0d beats taken and %0d cells finished while the line card held tready", what,
                     line_taken.size(), line_ids.size()));
        check_stall(result, {what, ", eight slots after the reset"}, port, 1'b1, 0, 0);
        stalled_ports[port] = 1'b0;
      end else if (b < 3) begin
        // later cells of the flow wait behind the begun one
        check_stall(result, {what, ", after the reset"}, port, 1'b0, 0, 0);
        for (int k = 0; k < 3; k++) later.push_back(tb_send_cell(src, port, 0, FAULT_NONE));
        wait_slots(24);
        result.check(line_ids.size() == 0 && line_taken.size() == b + 1, $sformatf(
                     "%s: %0d beats taken and %0d cells finished while the line card held tready", what,
                     line_taken.size(), line_ids.size()));
        check_stall(result, {what, ", later cells waiting"}, port, 1'b0, 0, 0);
        stalled_ports[port] = 1'b0;
      end
      wait_cells(2 + later.size(), 40);

      // the begun cell whole, then the one behind it, then the later ones
      result.check(line_ids.size() == 2 + later.size() && line_ids[0] == ids[0], $sformatf(
                   "%s: %0d cells finished after the restart, %0d expected, the begun one %0sfirst", what,
                   line_ids.size(), 2 + later.size(), line_ids.size() > 0 && line_ids[0] == ids[0] ? "" : "not "));
      result.check(line_ids.size() > 1 && line_ids[1] == ids[1], $sformatf(
                   "%s: the cell waiting behind the begun one %0s", what,
                   line_has(ids[1]) ? "left out of order" : "never left"));
      foreach (later[k])
        result.check(k + 2 < line_ids.size() && line_ids[k+2] == later[k], $sformatf(
                     "%s: later cell %0d of %0d not sent after the two held ones, in order", what, k + 1,
                     later.size()));
      second_offered = line_offered(ids[1]);
      result.check(second_offered > reset_last, $sformatf(
                   "%s: the cell behind the begun one first offered in cycle %0d, reset cycles %0d to %0d", what,
                   second_offered, reset_first, reset_last));
      result.check(!line_has(ids[2]), $sformatf("%s: the cell dropped while stalled left", what));
      lost++;

      // beats taken in the reset as the round planned, and CELLS without the cells finished in it
      in_reset_beats = 0;
      foreach (line_taken[k]) if (line_taken[k] >= reset_first && line_taken[k] <= reset_last) in_reset_beats++;
      result.check(in_reset_beats == (take_in_reset ? 1 : 0), $sformatf(
                   "%s: %0d beats taken in the reset, cycles %0d to %0d", what, in_reset_beats, reset_first,
                   reset_last));
      cells = (take_in_reset && b == 3 ? 0 : 1) + 1 + later.size();
      counted = 0;
      foreach (line_ends[k]) if (line_ends[k] > reset_last) counted++;
      check_stall(result, {what, ", after the restart"}, port, 1'b0, 0, 0);
      fx_rd(24'(tb_reg(REG_EGRESS_CELLS, port)), value);
      result.check(value == cells && counted == cells, $sformatf(
                   "%s: egress CELLS reads %0d after the restart, %0d cells finished after the reset, expected %0d",
                   what, value, counted, cells));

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
                 "%0d cells lost and %0d never left, %0d dropped at stalled ports", tb_count(COUNT_LOST), missing,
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
