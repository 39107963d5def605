  // ---------------------------------------------------------------- FAULT MODEL
  import "DPI-C" function void tb_fx_cm_cell(int id, int cm);
  import "DPI-C" function void tb_fx_fail_cm(int cm);
  import "DPI-C" function int tb_fx_loss(int in_cm);
  import "DPI-C" function int tb_inject_addr(int kind, int module_index, int index, int count, int step,
                                             output int data);

  // Shared with rsf_tb_model.h
  typedef enum int {
    INJ_CM_LINK,
    INJ_DIRECT_LINK,
    INJ_CM_SETUP,
    INJ_MSG,
    INJ_IM_ECC1,
    INJ_IM_ECC2,
    INJ_OM_ECC1,
    INJ_OM_ECC2,
    INJ_IM_POINTER,
    INJ_OM_POINTER,
    INJ_KINDS
  } inject_e;

  localparam int IRQ_LINK_TRIP = 0;
  localparam int IRQ_CAPTURE = 2;

  // ---------------------------------------------------------------- LINK WATCH
  // Per slot and IM, the CMs carrying one of its cells, from beat 0 on cm_in.
  bit fx_watch = 1'b0;
  int fx_y_limit = 8;  // bulks above this are errors
  int fx_bulk_sizes[8];
  int fx_bulk_over = 0;
  int fx_bulk_split = 0;  // one IM toward two OMs on the CMs in one slot

  always @(posedge clk) begin
    if (fx_watch && !in_reset && link_phase >= 0 && int'(cycle[1:0]) == link_phase) begin
      for (int i = 0; i < K; i++) begin
        automatic int cells = 0;
        automatic int om = -1;
        for (int c = 0; c < C; c++) begin
          rsf_link_beat_t b;
          rsf_tag_t tag;
          b = dut.cm_in[c][i];
          if (b.kind == LINK_CELL) begin
            tag = rsf_tag_t'(b.side);
            tb_fx_cm_cell(int'(b.data[159:128]), c);
            if (om >= 0 && int'(tag.dest_om) != om) fx_bulk_split++;
            om = int'(tag.dest_om);
            cells++;
          end
        end
        if (cells > 0) fx_bulk_sizes[cells]++;
        if (cells > fx_y_limit) fx_bulk_over++;
      end
    end
  end

  function automatic int bulks_below(int y);
    int total = 0;
    for (int size = 1; size < y; size++) total += fx_bulk_sizes[size];
    return total;
  endfunction

  function automatic void fx_clear_bulks();
    for (int y = 0; y < 8; y++) fx_bulk_sizes[y] = 0;
    fx_bulk_over = 0;
  endfunction

  // ---------------------------------------------------------------- FAULT HELPERS
  function automatic string inject_name(inject_e kind);
    return kind.name();
  endfunction

  // Writes the registers of one injection. ok is 0 when the register map has none.
  task automatic inject(test_result result, inject_e kind, int module_index, int index, int count,
                        output bit ok);
    int data;
    int addr;
    ok = 1'b1;
    for (int step = 0; step < 16; step++) begin
      addr = tb_inject_addr(int'(kind), module_index, index, count, step, data);
      if (addr == -1) break;
      if (addr < -1) begin
        ok = 1'b0;
        result.check(1'b0, $sformatf("no error-injection register for %s in the register map",
                                     inject_name(kind)));
        break;
      end
      apb_write(24'(addr), 32'(data));
    end
  endtask

  function automatic logic [31:0] cms_built();
    return (32'h1 << C) - 1;
  endfunction

  function automatic int popcount(logic [31:0] value);
    int ones = 0;
    for (int b = 0; b < 32; b++) ones += int'(value[b]);
    return ones;
  endfunction

  task automatic fx_ratio(test_result result, string figure, real low, real high);
    real ratio;
    ratio = real'(tb_count(COUNT_WINDOW_DELIVERED)) / real'(tb_count(COUNT_WINDOW_OFFERED));
    $display("RESULT name=%s figure=%s ratio=%0.5f offered=%0d delivered=%0d target=%0.3f..%0.3f",
             result.name, figure, ratio, tb_count(COUNT_WINDOW_OFFERED),
             tb_count(COUNT_WINDOW_DELIVERED), low, high);
    result.check(tb_count(COUNT_WINDOW_OFFERED) > 0 && ratio >= low && ratio <= high, $sformatf(
                 "%s: delivered/offered %0.5f outside %0.3f..%0.3f", figure, ratio, low, high));
  endtask

  // The first error, the log and the interrupt show an event of this kind and unit.
  task automatic fx_check_capture(test_result result, string what, int kind, int unit, int module_index);
    logic [31:0] first;
    logic [31:0] status;
    logic [31:0] count;
    apb_read(fx_addr(FX_FIRST_ERROR, 0), first);
    apb_read(fx_addr(FX_LOG_COUNT, 0), count);
    apb_read(fx_addr(FX_IRQ_STATUS, 0), status);
    result.check(first[15] && int'(first[3:0]) == kind && int'(first[12:11]) == unit &&
                 int'(first[10:8]) == module_index, $sformatf(
                 "%s: FIRST_ERROR %08x, expected kind %0d unit %0d module %0d", what, first, kind, unit,
                 module_index));
    result.check(count > 0, $sformatf("%s: LOG_COUNT is zero", what));
    result.check(status[IRQ_CAPTURE] && irq, $sformatf("%s: IRQ_STATUS %08x, irq_o %0d", what, status, irq));
    // clear the cause and the capture, the line drops
    apb_write(fx_addr(FX_IRQ_STATUS, 0), status);
    apb_write(fx_addr(FX_FIRST_ERROR, 0), 0);
    apb_write(fx_addr(FX_LOG_COUNT, 0), 0);
    @(negedge clk);
    result.check(!irq, $sformatf("%s: irq_o still high after IRQ_STATUS was cleared", what));
  endtask

  // ---------------------------------------------------------------- FAULT TESTS
  // A CM fails on its links under uniform 0.9 and its error rate takes it out of service.
  task automatic test_fault_failover(test_result result);
    int expected[DROP_REASONS];
    int cm = C / 2;
    int window = scaled(2000);
    int removed = -1;
    bit ok;
    logic [31:0] active;
    logic [31:0] tripped;
    set_ctrl(1'b0, 1'b0);
    fx_watch = 1'b1;
    irq_enabled = 1'b1;
    apb_write(fx_addr(FX_IRQ_ENABLE, 0), 32'h1 << IRQ_LINK_TRIP);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(scaled(2000));
    tb_fx_fail_cm(cm);
    for (int i = 0; i < K; i++) begin
      inject(result, INJ_CM_LINK, cm, i, 1000, ok);
      if (!ok) break;
    end
    for (int t = 0; ok && t < 400 && removed < 0; t++) begin
      apb_read(fx_addr(FX_CM_ACTIVE, 0), active);
      if (!active[cm]) removed = int'(slot_now());
      else wait_slots(1);
    end
    if (ok) begin
      result.check(removed >= 0, $sformatf("CM %0d never left service", cm));
      apb_read(fx_addr(FX_CM_TRIPPED, 0), tripped);
      result.check(tripped[cm], $sformatf("CM_TRIPPED %08x lacks CM %0d", tripped, cm));
      result.check(irq, "no interrupt for the trip");
      tb_set_window(removed + 64, removed + 64 + window);
      wait_slots(64 + window + 1);
    end
    drain();
    irq_enabled = 1'b0;
    apb_write(fx_addr(FX_IRQ_ENABLE, 0), 0);
    if (ok) fx_ratio(result, "failover", 0.98, 1.02);
    $display("RESULT name=%s figure=failover_lost inside=%0d elsewhere=%0d", result.name, tb_fx_loss(1),
             tb_fx_loss(0));
    result.check(tb_fx_loss(0) == 0, $sformatf("%0d cells lost that never entered CM %0d", tb_fx_loss(0),
                                                cm));
    no_drops(expected);
    finish(result, expected, 1'b0);
  endtask

  // CM mask writes at random phases under load, so removals meet accepted matches.
  task automatic test_fault_cm_remove_match(test_result result);
    int expected[DROP_REASONS];
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    // the write starts in each phase in turn, so its end meets the accept phase
    for (int k = 0; k < 40; k++) begin
      int cm = tb_random(C);
      while (int'(cycle[1:0]) != k % 4) @(posedge clk);
      set_cm_mask(cms_built() & ~(32'h1 << cm));
      wait_slots(1 + tb_random(6));
      repeat (tb_random(4)) @(posedge clk);
      set_cm_mask(cms_built());
      wait_slots(tb_random(12));
    end
    wait_slots(100);
    drain();
    no_drops(expected);
    finish(result, expected);
  endtask

  // y steps down by one CM at a time to C - 2 and back under load; bulks follow.
  task automatic test_fault_y_steps(test_result result);
    int expected[DROP_REASONS];
    int steps[$];
    logic [31:0] mask;
    set_ctrl(1'b0, 1'b0);
    for (int y = C; y >= (C > 2 ? C - 2 : 1); y--) steps.push_back(y);
    for (int y = steps[steps.size()-1] + 1; y <= C; y++) steps.push_back(y);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    fx_watch = 1'b1;
    foreach (steps[s]) begin
      int y = steps[s];
      mask = (32'h1 << y) - 1;
      fx_y_limit = 8;
      set_cm_mask(mask);
      // matches and read plans in flight finish under the old y
      wait_slots(8);
      fx_clear_bulks();
      fx_y_limit = y;
      wait_slots(scaled(1500));
      $display("RESULT name=%s figure=bulks_of_y y=%0d value=%0d smaller=%0d larger=%0d", result.name, y,
               fx_bulk_sizes[y], bulks_below(y), fx_bulk_over);
      result.check(fx_bulk_over == 0, $sformatf("y = %0d, slot %0d: %0d bulks larger than y", y, slot_now(),
                                                 fx_bulk_over));
      result.check(fx_bulk_sizes[y] > 0, $sformatf("y = %0d, slot %0d: no bulk of y cells", y, slot_now()));
    end
    fx_watch = 1'b0;
    result.check(fx_bulk_split == 0, $sformatf("%0d slots sent one IM's CM cells to two OMs", fx_bulk_split));
    drain();
    no_drops(expected);
    finish(result, expected);
  endtask

  // A direct link fails by injection while bulk unloads to its OM continue.
  task automatic test_fault_direct(test_result result);
    int expected[DROP_REASONS];
    int im = K > 2 ? 2 : 0;
    int om = (im + 3) % K;
    int sent_after;
    int tripped_slot = -1;
    bit ok;
    logic [31:0] active;
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8);
    wait_slots(300);
    inject(result, INJ_DIRECT_LINK, im, om, 1000, ok);
    for (int t = 0; ok && t < 400 && tripped_slot < 0; t++) begin
      apb_read(fx_addr(FX_DIRECT_ACTIVE, im), active);
      if ((active & tb_reg(REG_DIRECT_BIT, im * 8 + om)) == 0) tripped_slot = int'(slot_now());
      else wait_slots(1);
    end
    if (ok) begin
      result.check(tripped_slot >= 0, $sformatf("direct link %0d to %0d never left service", im, om));
      wait_slots(8);
      sent_after = direct_tx_cells(im, om);
      wait_slots(scaled(3000));
      result.check(direct_tx_cells(im, om) == sent_after, "the tripped direct link still carried cells");
      result.check(cm_pair_cells[im][om] > 0, "no bulk from the pair crossed the CMs");
    end
    drain();
    no_drops(expected);
    finish(result, expected, 1'b0);
  endtask

  // An uncorrectable row under the head cell of a bulk: that cell only is dropped and counted.
  task automatic test_fault_ecc_head(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int om = (im + 1) % K;
    bit ok;
    logic [31:0] drops;
    logic [31:0] mask;
    set_ctrl(1'b0, 1'b0);
    // with the direct link out of service every cell of the pair goes in a bulk
    apb_read(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask);
    apb_write(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask & ~tb_reg(REG_DIRECT_BIT, im * 8 + om));
    wait_slots(4);
    // the next row written in the idle IM is the head of the first bulk
    inject(result, INJ_IM_ECC2, im, 0, 1, ok);
    for (int k = 0; k < 8; k++)
      for (int l = 0; l < N; l++) void'(tb_send_cell(im * N + l, om * N + k % N, 0, FAULT_NONE));
    drain();
    if (ok) begin
      apb_read(fx_addr(FX_TX_ECC_DROPS, im), drops);
      result.check(drops == 1, $sformatf("IM %0d ECC_DROPS reads %0d, expected 1", im, drops));
      void'(tb_close_flows());
      result.check(tb_count(COUNT_LOST) == 1, $sformatf("%0d cells lost, expected 1", tb_count(COUNT_LOST)));
      result.check(cm_pair_cells[im][om] > 0, "no bulk from the pair crossed the CMs");
    end
    no_drops(expected);
    finish(result, expected, 1'b0);
  endtask

  // Each injection class once under light traffic.
  task automatic test_fault_classes(test_result result);
    int expected[DROP_REASONS];
    bit ok;
    int injected_losses = 0;
    // kind, target module and index, then the expected log entry
    inject_e kinds[8] = '{INJ_CM_LINK, INJ_DIRECT_LINK, INJ_CM_SETUP, INJ_MSG, INJ_IM_ECC1, INJ_IM_ECC2,
                          INJ_OM_ECC1, INJ_OM_ECC2};
    int target[8] = '{1, 1, 1, 1, 1, 1, 1, 1};
    int index[8] = '{0, 0, 0, 1, 0, 0, 0, 0};
    int log_kind[8] = '{0, 0, 4, 4, 1, 2, 1, 2};
    int log_unit[8] = '{2, 1, 2, 1, 0, 0, 1, 1};
    int log_module[8] = '{1, 0, 1, 1, 1, 1, 1, 1};
    bit loses[8] = '{1, 1, 1, 0, 0, 1, 0, 1};
    irq_enabled = 1'b1;
    apb_write(fx_addr(FX_IRQ_ENABLE, 0), 32'h1 << IRQ_CAPTURE);
    apb_write(fx_addr(FX_ERR_THRESHOLD, 0), 0);  // no trip
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(100);
    foreach (kinds[k]) begin
      apb_write(fx_addr(FX_FIRST_ERROR, 0), 0);
      apb_write(fx_addr(FX_LOG_COUNT, 0), 0);
      inject(result, kinds[k], target[k] % K, index[k], 1, ok);
      if (!ok) continue;
      if (loses[k]) injected_losses++;
      wait_slots(40);
      fx_check_capture(result, inject_name(kinds[k]), log_kind[k], log_unit[k], log_module[k] % K);
    end
    drain();
    irq_enabled = 1'b0;
    apb_write(fx_addr(FX_IRQ_ENABLE, 0), 0);
    void'(tb_close_flows());
    result.check(tb_count(COUNT_LOST) <= injected_losses, $sformatf(
                 "%0d cells lost for %0d injections that can lose one", tb_count(COUNT_LOST), injected_losses));
    no_drops(expected);
    finish(result, expected, 1'b0);
  endtask

  // Reset in mid-traffic with multicast, then unit and table access in the first cycles after it.
  task automatic test_fault_reset_mcast(test_result result);
    int expected[DROP_REASONS];
    logic [31:0] value;
    bit error;
    int waited;
    wait_slots(MC_CLEAR_SLOTS);
    mc_program_random(50, 6, P);
    tb_mc_set_traffic(0.2, 50, 6);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(200 + tb_random(40));
    repeat (tb_random(4)) @(posedge clk);
    traffic_on = 1'b0;
    assert_reset();
    drop_sources();
    tb_restart();
    clear_link_counts();
    repeat (12) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    // a unit register and the table, in the first cycles after reset
    mc_table_access(1'b0, 24'(tb_reg(REG_INGRESS_CELLS, P - 1)), 0, value, error, waited);
    result.check(!error && value == 0, $sformatf("ingress CELLS after reset: pslverr %0d, %08x", error, value));
    mc_table_access(1'b0, fx_addr(FX_MC_HIGH, 50), 0, value, error, waited);
    result.check(!error && value == 0, $sformatf("table after reset: pslverr %0d, %08x", error, value));
    mc_table_access(1'b0, 24'(tb_reg(REG_CM_MASK, 0)), 0, value, error, waited);
    result.check(!error && value == cms_built(), $sformatf("CM_MASK after reset: %08x", value));
    // traffic again once the table is written back
    wait_slots(MC_CLEAR_SLOTS);
    mc_program_random(50, 6, P);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(3000));
    drain();
    mc_check_copies(result, 0);
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic run_fault_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      "fault_failover": test_fault_failover(result);
      "fault_cm_remove_match": test_fault_cm_remove_match(result);
      "fault_y_steps": test_fault_y_steps(result);
      "fault_direct": test_fault_direct(result);
      "fault_ecc_head": test_fault_ecc_head(result);
      "fault_classes": test_fault_classes(result);
      "fault_reset_mcast": test_fault_reset_mcast(result);
      default: found = 1'b0;
    endcase
  endtask
