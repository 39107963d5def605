  // ---------------------------------------------------------------- EVENT COUNTS
  // Random error pulses from every source. The bench counts link events once per link and slot
  // and every other bit once per pulse, and sets the interrupt causes it expects.
  task automatic test_events();
    longint unsigned expected[5];
    bit seen_link[string];
    logic [31:0] expected_irq;
    logic [31:0] value;

    write_ok(FM + F_ERR_THRESHOLD, 0);
    for (int kind = 0; kind < 5; kind++) begin
      write_ok(FM + 32'(F_EVENTS + 4 * kind), 0);
      expected[kind] = 0;
    end
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    expected_irq = 0;

    for (int round = 0; round < 60; round++) begin
      int picks = $urandom_range(1, 3);
      int hold = $urandom_range(1, 2);
      string unit_name[3];
      int index[3];
      int bit_index[3];
      cycles($urandom_range(0, 5));
      for (int pick = 0; pick < picks; pick++) begin
        int unit_pick = $urandom_range(0, 2);
        bit link_event = unit_pick != 0 && $urandom_range(0, 1) == 1;
        unit_name[pick] = unit_pick == 0 ? "im" : unit_pick == 1 ? "om" : "cm";
        index[pick] = $urandom_range(0, (unit_pick == 2 ? C : K) - 1);
        if (link_event) begin
          bit_index[pick] = $urandom_range(0, (unit_pick == 1 ? K + C : K) - 1);
        end else begin
          bit_index[pick] = $urandom_range(MAX_LINKS, MAX_LINKS + KINDS - 1);
        end
      end
      @(negedge clk_i);
      for (int held = 0; held < hold; held++) begin
        for (int pick = 0; pick < picks; pick++) begin
          if (unit_name[pick] == "im") im_err[index[pick]][bit_index[pick]] = 1'b1;
          else if (unit_name[pick] == "om") om_err[index[pick]][bit_index[pick]] = 1'b1;
          else cm_err[index[pick]][bit_index[pick]] = 1'b1;
        end
        // Distinct pulses of this cycle
        for (int pick = 0; pick < picks; pick++) begin
          bit repeated = 1'b0;
          string key = $sformatf("%s%0d.%0d", unit_name[pick], index[pick], bit_index[pick]);
          for (int other = 0; other < pick; other++) begin
            if (unit_name[other] == unit_name[pick] && index[other] == index[pick] &&
                bit_index[other] == bit_index[pick])
              repeated = 1'b1;
          end
          if (repeated) continue;
          if (bit_index[pick] < MAX_LINKS) begin
            string slot_key = $sformatf("%s@%0d", key, model_slot());
            if (!seen_link.exists(slot_key)) begin
              seen_link[slot_key] = 1'b1;
              expected[0]++;
            end
            expected_irq |= 1 << IRQ_LINK_ERROR;
          end else begin
            int kind = bit_index[pick] - MAX_LINKS;
            expected[kind+1]++;
            expected_irq |= kind == 0 ? 1 << IRQ_CORRECTED : kind == 1 ? 1 << IRQ_UNCORRECTABLE :
                kind == 2 ? 1 << IRQ_FATAL : 1 << IRQ_MESSAGE;
          end
        end
        @(negedge clk_i);
      end
      for (int im = 0; im < K; im++) begin
        im_err[im] = '0;
        om_err[im] = '0;
      end
      for (int cm = 0; cm < C; cm++) cm_err[cm] = '0;
    end
    cycles(6);
    for (int kind = 0; kind < 5; kind++) begin
      read_expect(FM + 32'(F_EVENTS + 4 * kind), 32'(expected[kind]), $sformatf(
                  "EVENTS[%0d]", kind));
    end
    read_value(GLOBAL + G_IRQ_STATUS, value);
    check((value & ~(1 << IRQ_CAPTURE)) == expected_irq, $sformatf(
          "IRQ_STATUS after the events %02h expected %02h", value, expected_irq));
    check(expected[0] > 0 && expected[1] > 0 && expected[4] > 0, "event mix too thin");
    write_ok(FM + 32'(F_EVENTS + 4 * 3), 0);
    read_expect(FM + 32'(F_EVENTS + 4 * 3), 0, "EVENTS cleared");
    write_ok(FM + F_ERR_THRESHOLD, 4);
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
  endtask

  // ---------------------------------------------------------------- CM RESTART
  // Timeline from the fault manager section: out of service from the first slot s that starts
  // after the write is taken, reset in s + 4 and s + 5, back in service from s + 7.
  int restart_errors_seen;

  task automatic watch_restart(int cm, int first_slot, bit in_service_before, int until_slot);
    while (model_slot() < until_slot) begin
      int now = model_slot();
      bit expect_mask = now < first_slot ? in_service_before : now >= first_slot + 7;
      bit expect_run = !(now == first_slot + 4 || now == first_slot + 5);
      check(mask.cm[cm] == expect_mask, $sformatf(
            "CM %0d mask %0b in slot %0d, restart from slot %0d", cm, mask.cm[cm], now,
            first_slot));
      check(cm_rst_n[cm] == expect_run, $sformatf(
            "CM %0d reset %0b in slot %0d, restart from slot %0d", cm, !cm_rst_n[cm], now,
            first_slot));
      for (int other = 0; other < C; other++) begin
        if (other != cm) check(cm_rst_n[other], $sformatf("CM %0d reset by a restart", other));
      end
      @(negedge clk_i);
    end
  endtask

  task automatic restart_round(int cm, bit in_service_before);
    int first_slot;
    logic [31:0] value;
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    if (!in_service_before) write_mask(F_CM_MASK, CM_BUILT & ~(1 << cm));
    cycles($urandom_range(0, 3));
    write_ok(FM + F_RESTART_CM, 1 << cm);
    first_slot = (ready_cycle - 2) / 4 + 1;
    fork
      watch_restart(cm, first_slot, in_service_before, first_slot + 10);
      begin
        read_expect(FM + F_RESTART_CM, 1 << cm, "RESTART_CM while restarting");
        // Neither a mask write nor a second restart changes the timeline.
        write_ok(FM + F_CM_MASK, CM_BUILT);
        write_ok(FM + F_RESTART_CM, 1 << cm);
        read_value(GLOBAL + G_IRQ_STATUS, value);
        check(value[IRQ_RESTART_DONE] == 1'b0, "RESTART_DONE early");
      end
    join
    read_expect(FM + F_RESTART_CM, 0, "RESTART_CM after the restart");
    read_expect(FM + F_CM_MASK, CM_BUILT, "CM_MASK after the restart");
    read_value(GLOBAL + G_IRQ_STATUS, value);
    check(value[IRQ_RESTART_DONE], "RESTART_DONE not raised");
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_restart();
    for (int round = 0; round < 3; round++) begin
      int cm = $urandom_range(0, C - 1);
      restart_round(cm, round != 1);
      cycles(48);
      read_expect(FM + F_RESTART_CM, 0, "every restart ended");
    end
    write_mask(F_CM_MASK, CM_BUILT);
  endtask

  // ---------------------------------------------------------------- IM AND OM RESTART
  // IM: out of service from s, reset in s + D and s + D + 1, back in service from s + D + 3, the
  // epoch one higher from s + D. OM: out of service from s, reset in b and b + 1, where b is the
  // first boundary from s + 8 on that ends a slot drained in every cycle, back from b + 3.
  localparam int IM_DRAIN = CFG.ib_cells + CFG.ib_cells / 8;

  task automatic im_restart_round(int im);
    int first_slot;
    logic [31:0] value;
    logic [3:0] epoch_before;
    read_value(FM + F_IM_EPOCH, value);
    epoch_before = value[4*im+:4];
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    cycles($urandom_range(0, 3));
    write_ok(FM + F_RESTART_IM, 1 << im);
    first_slot = (ready_cycle - 2) / 4 + 1;
    fork
      while (model_slot() < first_slot + IM_DRAIN + 6) begin
        int now = model_slot();
        bit expect_active = now < first_slot || now >= first_slot + IM_DRAIN + 3;
        bit expect_run = !(now == first_slot + IM_DRAIN || now == first_slot + IM_DRAIN + 1);
        logic [3:0] expect_epoch = now >= first_slot + IM_DRAIN ? epoch_before + 1 : epoch_before;
        check(im_active[im] == expect_active, $sformatf(
              "IM %0d active %0b in slot %0d, restart from slot %0d", im, im_active[im], now,
              first_slot));
        check(im_rst_n[im] == expect_run, $sformatf(
              "IM %0d reset %0b in slot %0d, restart from slot %0d", im, !im_rst_n[im], now,
              first_slot));
        check(epoch[im] == expect_epoch, $sformatf(
              "IM %0d epoch %0d in slot %0d, expected %0d", im, epoch[im], now, expect_epoch));
        for (int other = 0; other < K; other++) begin
          if (other != im) check(im_rst_n[other] && im_active[other] && om_rst_n[other],
                                 $sformatf("IM %0d restart touched module %0d", im, other));
        end
        check(mask.om == MODULE_BUILT && cm_rst_n == '1, "IM restart changed the masks");
        @(negedge clk_i);
      end
      begin
        read_expect(FM + F_RESTART_IM, 1 << im, "RESTART_IM while restarting");
        write_ok(FM + F_RESTART_IM, 1 << im);
        while (model_slot() < first_slot + IM_DRAIN - 1) @(negedge clk_i);
        read_value(GLOBAL + G_IRQ_STATUS, value);
        check(value[IRQ_RESTART_DONE] == 1'b0, "RESTART_DONE early");
        while (model_slot() < first_slot + IM_DRAIN) @(negedge clk_i);
        cycles(2);
        read_expect(FM + F_MODULE_RESET, 1 << (8 + im), "MODULE_RESET in the IM reset");
        read_expect(FM + F_IM_ACTIVE, 32'(MODULE_BUILT) & ~(1 << im), "IM_ACTIVE in the restart");
      end
    join
    read_expect(FM + F_RESTART_IM, 0, "RESTART_IM after the restart");
    read_expect(FM + F_MODULE_RESET, 0, "MODULE_RESET after the restart");
    read_value(FM + F_IM_EPOCH, value);
    check(value[4*im+:4] == 4'(epoch_before + 1), $sformatf("IM_EPOCH %08h after restart", value));
    read_value(GLOBAL + G_IRQ_STATUS, value);
    check(value[IRQ_RESTART_DONE], "RESTART_DONE not raised after an IM restart");
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic om_restart_round(int om, bit in_service_before);
    int first_slot;
    int drained_from;
    int glitch_slot;
    int glitch_phase;
    int reset_slot;
    logic [31:0] value;
    bit slot_ok[int];
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    if (!in_service_before) write_mask(F_OM_MASK, MODULE_BUILT & ~(1 << om));
    om_drained[om] = 1'b0;
    cycles($urandom_range(0, 3));
    write_ok(FM + F_RESTART_OM, 1 << om);
    first_slot = (ready_cycle - 2) / 4 + 1;
    drained_from = first_slot + $urandom_range(0, 14);
    glitch_slot = drained_from + $urandom_range(0, 10);
    glitch_phase = $urandom_range(0, 3);
    for (int slot_index = first_slot; slot_index < first_slot + 40; slot_index++) begin
      slot_ok[slot_index] = slot_index >= drained_from && slot_index != glitch_slot;
    end
    reset_slot = first_slot + 8;
    while (!slot_ok[reset_slot-1]) reset_slot++;
    fork
      while (model_slot() < reset_slot + 6) begin
        int now = model_slot();
        bit expect_mask = now < first_slot ? in_service_before : now >= reset_slot + 3;
        bit expect_run = !(now == reset_slot || now == reset_slot + 1);
        om_drained[om] = now >= drained_from
            && !(now == glitch_slot && model_phase() == glitch_phase);
        check(mask.om[om] == expect_mask, $sformatf(
              "OM %0d mask %0b in slot %0d, restart from slot %0d, reset expected in %0d", om,
              mask.om[om], now, first_slot, reset_slot));
        check(om_rst_n[om] == expect_run, $sformatf(
              "OM %0d reset %0b in slot %0d, restart from slot %0d, reset expected in %0d", om,
              !om_rst_n[om], now, first_slot, reset_slot));
        for (int other = 0; other < K; other++) begin
          if (other != om) check(om_rst_n[other] && im_rst_n[other] && im_active[other],
                                 $sformatf("OM %0d restart touched module %0d", om, other));
        end
        @(negedge clk_i);
      end
      begin
        read_expect(FM + F_RESTART_OM, 1 << om, "RESTART_OM while restarting");
        write_ok(FM + F_OM_MASK, MODULE_BUILT);
        write_ok(FM + F_RESTART_OM, 1 << om);
      end
    join
    om_drained[om] = 1'b1;
    read_expect(FM + F_RESTART_OM, 0, "RESTART_OM after the restart");
    read_expect(FM + F_OM_MASK, MODULE_BUILT, "OM_MASK after the restart");
    read_value(GLOBAL + G_IRQ_STATUS, value);
    check(value[IRQ_RESTART_DONE], "RESTART_DONE not raised after an OM restart");
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
  endtask

  task automatic test_module_restart();
    read_expect(FM + F_RESTART_IM, 0, "RESTART_IM reset value");
    read_expect(FM + F_RESTART_OM, 0, "RESTART_OM reset value");
    read_expect(FM + F_MODULE_RESET, 0, "MODULE_RESET reset value");
    read_expect(FM + F_IM_ACTIVE, 32'(MODULE_BUILT), "IM_ACTIVE reset value");
    for (int round = 0; round < 2; round++) begin
      im_restart_round($urandom_range(0, K - 1));
      cycles(8);
    end
    for (int round = 0; round < 3; round++) begin
      om_restart_round($urandom_range(0, K - 1), round != 1);
      cycles(8);
    end
    write_mask(F_OM_MASK, MODULE_BUILT);
  endtask

  // ---------------------------------------------------------------- INJECTION SCHEDULE
  // Every hit the injector drives, one record per cycle and target, against a model of the
  // injection slots in the interface document.
  typedef struct packed {
    int          cycle;
    logic [3:0]  what;   // 0 link, 1 setup, 2 message, 3 IM RAM, 4 OM RAM
    logic [31:0] fields;
  } hit_t;

  hit_t seen_hits[$];
  bit watch_hits = 1'b0;

  always @(negedge clk_i) begin
    if (watch_hits && rst_n) begin
      if (inj_link_hit) begin
        seen_hits.push_back('{cycle, 4'd0, {22'd0, inj_link_kind, inj_link_a, inj_link_b,
                                            inj_link_bit}});
      end
      if (inj_setup_hit) seen_hits.push_back('{cycle, 4'd1, {24'd0, inj_setup_im, 1'b0,
                                                              inj_setup_cm, 1'b0}});
      if (msg_inject.load) begin
        seen_hits.push_back('{cycle, 4'd2, {6'd0, msg_inject.kind, msg_inject.lane,
                                            msg_inject.im, msg_inject.om, msg_inject.count}});
      end
      for (int index = 0; index < K; index++) begin
        if (im_ram[index] != '0) seen_hits.push_back('{cycle, 4'd3, {29'(index), im_ram[index]}});
        if (om_ram[index] != '0) seen_hits.push_back('{cycle, 4'd4, {29'(index), om_ram[index]}});
      end
    end
  end

  function automatic hit_t expected_hit(int slot_index, int kind, int a, int b, int lane,
                                        int phase_pick, int bit_pick);
    hit_t hit;
    hit.cycle = 4 * slot_index;
    hit.fields = '0;
    if (kind >= 1 && kind <= 3) begin
      hit.cycle += phase_pick;
      hit.what = 4'd0;
      hit.fields = {22'd0, 2'(kind - 1), 3'(a), 3'(b), 2'(bit_pick)};
    end else if (kind == 4) begin
      hit.cycle += 3;
      hit.what = 4'd1;
      hit.fields = {24'd0, 3'(a), 1'b0, 3'(b), 1'b0};
    end else if (kind <= 9) begin
      hit.what = 4'd2;
      hit.fields = {6'd0, 3'(kind - 4), 1'(lane), 3'(a), 3'(b), 16'd1};
    end else begin
      hit.what = kind == 10 ? 4'd3 : 4'd4;
      // row_single is the top bit of the request
      hit.fields = {29'(a), 3'(4 >> b)};
    end
    return hit;
  endfunction

  function automatic logic [31:0] target_word(int kind, int a, int b, int lane, int phase_pick,
                                              int bit_pick);
    return 32'(kind) | 32'(a) << 4 | 32'(b) << 8 | 32'(lane) << 12 | 32'(phase_pick) << 16 |
        32'(bit_pick) << 20;
  endfunction

  function automatic void compare_hits(hit_t expected[$], string what);
    check(seen_hits.size() == expected.size(), $sformatf(
          "%s: %0d hits, expected %0d", what, seen_hits.size(), expected.size()));
    for (int index = 0; index < expected.size() && index < seen_hits.size(); index++) begin
      check(seen_hits[index] == expected[index], $sformatf(
            "%s: hit %0d cycle %0d what %0d fields %08h, expected cycle %0d what %0d fields %08h",
            what, index, seen_hits[index].cycle, seen_hits[index].what, seen_hits[index].fields,
            expected[index].cycle, expected[index].what, expected[index].fields));
    end
  endfunction

  task automatic test_inject_schedule();
    int done_total = 0;
    logic [31:0] value;

    // Reset values and readback
    read_expect(INJ + I_TARGET, 0, "INJ_TARGET reset");
    read_expect(INJ + I_INTERVAL, 1, "INJ_INTERVAL reset");
    read_expect(INJ + I_COUNT, 0, "INJ_COUNT reset");
    read_expect(INJ + I_DONE, 0, "INJ_DONE reset");
    read_expect(INJ + I_CM_FAIL, 0, "INJ_CM_FAIL reset");
    read_expect(INJ + I_CM_SILENT, 0, "INJ_CM_SILENT reset");
    write_ok(INJ + I_TARGET, 32'hFFFF_FFFF);
    read_expect(INJ + I_TARGET, 32'h0033_177F, "INJ_TARGET spare bits");
    write_ok(INJ + I_CM_FAIL, 32'hFFFF_FFFF);
    read_expect(INJ + I_CM_FAIL, CM_BUILT, "INJ_CM_FAIL beyond the build");
    check(32'(inj_cm_fail) == CM_BUILT && inj_cm_silent == '0, "failing CM outputs");
    write_ok(INJ + I_CM_FAIL, 0);
    write_ok(INJ + I_CM_SILENT, 1);
    check(inj_cm_silent == C'(1) && inj_cm_fail == '0, "silent CM outputs");
    write_ok(INJ + I_CM_SILENT, 0);
    write_ok(INJ + I_TARGET, 0);

    // Every kind, counted runs at random intervals
    seen_hits.delete();
    watch_hits = 1'b1;
    for (int round = 0; round < 33; round++) begin
      hit_t expected[$];
      int kind = round % 11 + 1;
      int a = $urandom_range(0, kind == 3 ? C - 1 : K - 1);
      int b = $urandom_range(0, (kind == 2 || kind == 4) ? C - 1 : K - 1);
      int lane = $urandom_range(0, 1);
      int phase_pick = $urandom_range(0, 3);
      int bit_pick = $urandom_range(0, 3);
      int count = $urandom_range(1, 4);
      int interval = $urandom_range(0, 3);
      int step = interval > 1 ? interval : 1;
      int first_slot;
      if (kind >= 10) b = $urandom_range(0, 2);
      write_ok(INJ + I_TARGET, target_word(kind, a, b, lane, phase_pick, bit_pick));
      write_ok(INJ + I_INTERVAL, interval);
      cycles($urandom_range(0, 3));
      seen_hits.delete();
      write_ok(INJ + I_COUNT, count);
      first_slot = (ready_cycle - 2) / 4 + 1;
      for (int index = 0; index < count; index++) begin
        expected.push_back(expected_hit(first_slot + index * step, kind, a, b, lane, phase_pick,
                                        bit_pick));
      end
      while (model_slot() < first_slot + count * step + 1) @(negedge clk_i);
      compare_hits(expected, $sformatf("kind %0d count %0d interval %0d", kind, count, interval));
      done_total += count;
      read_expect(INJ + I_COUNT, 0, "INJ_COUNT after the run");
    end
    read_expect(INJ + I_DONE, 32'(done_total), "INJ_DONE");

    // Repeating until stopped, every third slot
    begin
      hit_t expected[$];
      int first_slot;
      int stop_slot;
      write_ok(INJ + I_TARGET, target_word(1, K - 1, 0, 0, 2, 1));
      write_ok(INJ + I_INTERVAL, 3);
      write_ok(INJ + I_DONE, 0);
      seen_hits.delete();
      write_ok(INJ + I_COUNT, 32'h8000_0000);
      first_slot = (ready_cycle - 2) / 4 + 1;
      cycles($urandom_range(60, 90));
      read_expect(INJ + I_COUNT, 32'h8000_0000, "INJ_COUNT while repeating");
      write_ok(INJ + I_COUNT, 0);
      stop_slot = (ready_cycle - 2) / 4;
      for (int slot_index = first_slot; slot_index <= stop_slot; slot_index += 3) begin
        expected.push_back(expected_hit(slot_index, 1, K - 1, 0, 0, 2, 1));
      end
      cycles(24);
      compare_hits(expected, "repeating run");
      read_expect(INJ + I_DONE, 32'(expected.size()), "INJ_DONE of the repeating run");
    end

    // A stop before the first slot, and a count of zero, make nothing
    seen_hits.delete();
    write_ok(INJ + I_COUNT, 0);
    cycles(16);
    check(seen_hits.size() == 0, "hits with a count of zero");
    watch_hits = 1'b0;
    write_ok(INJ + I_TARGET, 0);
    write_ok(INJ + I_INTERVAL, 1);
  endtask

  // ---------------------------------------------------------------- LINK XOR
  task automatic test_inject_xor();
    for (int round = 0; round < 200; round++) begin
      rsf_link_beat_t expected;
      @(negedge clk_i);
      xor_in.kind = 2'($urandom);
      for (int word = 0; word < BEAT_W / 32; word++) xor_in.data[32*word+:32] = $urandom;
      xor_in.side = {$urandom, $urandom};
      xor_hit = 1'($urandom);
      xor_bit = 2'($urandom);
      xor_fail = $urandom_range(0, 3) == 0;
      xor_silent = $urandom_range(0, 5) == 0;
      expected = xor_in;
      if (xor_hit) begin
        case (xor_bit)
          2'd0: expected.data[0] ^= 1'b1;
          2'd1: expected.side[0] ^= 1'b1;
          2'd2: expected.kind[0] ^= 1'b1;
          default: expected.data[BEAT_W-1] ^= 1'b1;
        endcase
      end
      if (xor_fail) expected.data[0] ^= 1'b1;
      if (xor_silent) expected = '0;
      #1;
      check(xor_out == expected, $sformatf(
            "link XOR hit %0b bit %0d fail %0b silent %0b", xor_hit, xor_bit, xor_fail,
            xor_silent));
    end
    xor_hit = 1'b0;
    xor_fail = 1'b0;
    xor_silent = 1'b0;
  endtask
