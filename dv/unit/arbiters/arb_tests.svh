// ---------------------------------------------------------------- HAND CHECKS
// Expectations below are worked out from the counter pipeline rules. Slot s of
// a test is the s-th step after reset. Cells enqueued before step s are in PV
// from slot s+1, settings set before step s apply from slot s+1, and the plan
// for slot T is handed out in slot T-3.

task automatic expect_pv(input int im, input int queue, input int expected, input string what);
  expect_int(int'(pv_tap[im][queue]), expected, $sformatf("%s: PV(%0d,%0d)", what, im, queue));
endtask

task automatic expect_plan(input int plan_slot, input int im, input int direct, input int direct_cls,
                           input int bulk_om, input int count0, input int count1,
                           input string what);
  int seen[PLAN_FIELDS];
  for (int f = 0; f < PLAN_FIELDS; f++) seen[f] = rtl_plan[plan_slot%PLAN_HISTORY][im][f];
  if (direct == 0 && bulk_om < 0) begin
    expect_int(seen[F_DIRECT_VALID], -1, $sformatf("%s: no plan of IM %0d for slot %0d", what, im,
                                                   plan_slot + 3));
    return;
  end
  expect_int(seen[F_DIRECT_VALID], direct, $sformatf("%s: direct_valid", what));
  expect_int(seen[F_DIRECT_CLS], direct_cls, $sformatf("%s: direct_cls", what));
  expect_int(seen[F_BULK_VALID], int'(bulk_om >= 0), $sformatf("%s: bulk_valid", what));
  if (bulk_om < 0) return;
  expect_int(seen[F_BULK_OM], bulk_om, $sformatf("%s: bulk_om", what));
  expect_int(seen[F_BULK_COUNT0], count0, $sformatf("%s: bulk_count[0]", what));
  expect_int(seen[F_BULK_COUNT1], count1, $sformatf("%s: bulk_count[1]", what));
endtask

task automatic start_case(input string name, input bit use_model);
  $display("case %s", name);
  default_settings();
  cut_percent = 0;
  model_on = use_model;
  grants_seen = 0;
  reset_bench();
endtask

function automatic int all_cms();
  return (1 << CMS) - 1;
endfunction

// ---------------------------------------------------------------- DIRECTED CASES
// One queue with y + 1 cells: the direct cell and a bulk of y, pointers one
// beyond the partner.
task automatic case_single_bulk();
  int om = K - 1;
  int q = uq_index(om, 0);
  start_case("single bulk", 1);
  enqueue(0, q, CMS + 1);
  step_slot();
  expect_pv(0, q, CMS + 1, "reported");
  step_slot();
  expect_pv(0, q, 0, "after fill and bulk");
  expect_int(int'(grant_ptr_tap[om]), 1, "grant pointer after the confirm");
  expect_int(int'(accept_ptr_tap[0]), 0, "accept pointer before the confirm arrives");
  step_slot();
  expect_int(int'(accept_ptr_tap[0]), (om + 1) % K, "accept pointer after the confirm");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, om, CMS, 0, "plan for slot 6");
  expect_plan(4, 0, 0, 0, -1, 0, 0, "plan for slot 7");
  expect_int(int'(ia_counter_tap[0][0]), 1, "lane 0 matches of IM 0");
  expect_int(int'(oa_counter_tap[om][1]), 1, "confirms of the OM");
endtask

// Iteration 2 for slot 6 and iteration 1 for slot 7 both grant IM 0 from OM
// 5. Lane 1 reserves y first, and lane 0 is declined unless y more cells remain.
task automatic case_two_lanes(input int extra);
  int om = K > 5 ? 5 : K - 1;
  int q = uq_index(om, 0);
  int left;
  start_case(extra != 0 ? "two lanes, both accepted" : "two lanes, lane 0 declined", 1);
  set_mode(0, 1);
  enqueue(0, q, CMS);
  step_slot();
  enqueue(0, q, CMS + 1 + extra);
  step_slot();
  // Slot 1: fill leaves y - 1, no request, no iteration 2 (slot 0 ran one iteration)
  expect_pv(0, q, CMS - 1 + CMS + 1 + extra, "slot 1 leaves y - 1 plus the new cells");
  step_slot();
  // Slot 2: fill leaves 2y - 1 + extra, lane 1 takes y, lane 0 needs y more
  left = extra != 0 ? CMS - 1 + extra - CMS : CMS - 1;
  expect_pv(0, q, left, "after both accepts");
  expect_int(int'(grant_ptr_tap[om]), extra != 0 ? 1 : 0, "grant pointer moves on lane 0 only");
  step_slot();
  expect_int(int'(accept_ptr_tap[0]), extra != 0 ? (om + 1) % K : 0, "accept pointer");
  expect_int(int'(ia_counter_tap[0][2]), extra != 0 ? 0 : 1, "declined grants");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, om, CMS, 0, "slot 6 from lane 1");
  if (extra != 0) expect_plan(4, 0, 1 << om, 0, om, CMS, 0, "slot 7 from lane 0");
  else expect_plan(4, 0, 1 << om, 0, -1, 0, 0, "slot 7 direct only");
  expect_int(int'(ia_counter_tap[0][1]), 1, "lane 1 matches");
  expect_int(int'(ia_counter_tap[0][0]), extra != 0 ? 1 : 0, "lane 0 matches");
endtask

// Both lanes of one OM busy at once. In slot 1 OM B grants IM 0, which takes
// OM A instead. In slot 2 OM B grants IM 1 on lane 1 for slot 6 and IM 0 on
// lane 0 for slot 7, and both accept.
task automatic case_lanes_apart();
  int om_a = 1;
  int om_b = 2;
  int cells = 15;
  start_case("lanes apart", 1);
  set_mode(0, 1);
  enqueue(0, uq_index(om_a, 0), cells);
  enqueue(0, uq_index(om_b, 0), cells);
  enqueue(1, uq_index(om_b, 0), cells);
  step_slot();
  step_slot();
  expect_pv(0, uq_index(om_a, 0), cells - 1 - CMS, "slot 1 IM 0 takes OM A");
  expect_pv(0, uq_index(om_b, 0), cells - 1, "slot 1 IM 0 leaves OM B");
  expect_int(int'(grant_ptr_tap[om_b]), 0, "OM B unmatched in slot 1");
  step_slot();
  expect_pv(0, uq_index(om_b, 0), cells - 2 - CMS, "slot 2 IM 0 takes OM B on lane 0");
  expect_pv(1, uq_index(om_b, 0), cells - 2 - CMS, "slot 2 IM 1 takes OM B on lane 1");
  expect_int(int'(grant_ptr_tap[om_b]), 1, "OM B pointer after IM 0");
  expect_int(int'(grant_ptr_tap[om_a]), 1, "OM A pointer unchanged");
  step_slot();
  // Counters lag two cycles, so at the start of slot 4 they hold slots 1 and 2
  expect_int(int'(oa_counter_tap[om_b][1]), 2, "OM B confirms");
  expect_int(int'(ia_counter_tap[1][1]), 1, "IM 1 lane 1 matches");
  expect_int(int'(ia_counter_tap[0][0]), 2, "IM 0 lane 0 matches");
  expect_int(int'(accept_ptr_tap[0]), om_b + 1, "IM 0 accept pointer");
  run_slots(2);
  expect_plan(3, 0, (1 << om_a) | (1 << om_b), 0, om_a, CMS, 0, "IM 0 slot 6");
  expect_plan(3, 1, 1 << om_b, 0, om_b, CMS, 0, "IM 1 slot 6 from lane 1");
  expect_plan(4, 0, (1 << om_a) | (1 << om_b), 0, om_b, CMS, 0, "IM 0 slot 7");
  expect_plan(4, 1, 1 << om_b, 0, -1, 0, 0, "IM 1 slot 7");
endtask

// Eager grants: a full load wins, else the largest count, else the pointer.
task automatic case_eager();
  int y = CMS;
  start_case("eager full load", 1);
  set_mode(1, 0);
  enqueue(0, 0, 1 + y - 2);
  enqueue(1, 0, 1 + y + 2);
  enqueue(2, 0, 1 + y - 1);
  step_slot();
  step_slot();
  expect_int(int'(grant_ptr_tap[0]), 2, "grant pointer after the full load");
  expect_pv(1, 0, 2, "full IM after its bulk");
  expect_pv(0, 0, y - 2, "IM 0 untouched");
  run_slots(2);
  expect_plan(3, 1, 1, 0, 0, y, 0, "bulk of the full load");

  start_case("eager largest count", 1);
  set_mode(1, 0);
  enqueue(0, 0, 1 + y - 2);
  enqueue(1, 0, 1 + y - 1);
  enqueue(2, 0, 1 + y - 2);
  step_slot();
  step_slot();
  expect_int(int'(grant_ptr_tap[0]), 2, "grant pointer after the largest count");
  expect_pv(1, 0, 0, "largest count after its bulk");
  run_slots(2);
  expect_plan(3, 1, 1, 0, 0, y - 1, 0, "bulk of the largest count");

  start_case("eager tie", 1);
  set_mode(1, 0);
  enqueue(K - 1, 0, 3);
  enqueue(2, 0, 3);
  step_slot();
  step_slot();
  expect_int(int'(grant_ptr_tap[0]), 3, "tie goes to IM 2 from pointer 0");
  step_slot();
  expect_int(int'(grant_ptr_tap[0]), 0, "next tie goes to the other IM");
  expect_pv(K - 1, 0, 0, "other IM after its bulk");
endtask

// y follows the CM mask of the slot of the fill, and y = 0 stops requests.
task automatic case_threshold_moves();
  int om = K - 1;
  int q = uq_index(om, 0);
  int y_small = CMS / 2;
  start_case("threshold moves", 1);
  set_cm_mask((1 << y_small) - 1);
  enqueue(K - 1, q, y_small + 1);
  step_slot();
  step_slot();
  expect_pv(K - 1, q, 0, "bulk of the small y");
  set_cm_mask(all_cms());
  enqueue(K - 1, q, y_small + 1);
  run_slots(2);
  expect_plan(3, K - 1, 1 << om, 0, om, y_small, 0, "plan under the small y");
  expect_pv(K - 1, q, y_small, "no request under the full y");
  set_cm_mask(0);
  enqueue(K - 1, q, 15);
  step_slot();
  step_slot();
  expect_pv(K - 1, q, y_small - 1 + 15 - 1, "only the fill with y = 0");
  expect_int(grants_seen, 1, "grants in the whole case");
endtask

// A direct link out of service: no fill on it, and a request with any backlog.
task automatic case_direct_down();
  start_case("direct down", 1);
  set_direct_mask(1, direct_all() & ~(1 << 2));
  enqueue(1, uq_index(2, 0), 2);
  enqueue(1, uq_index(3, 0), 2);
  step_slot();
  step_slot();
  expect_pv(1, uq_index(2, 0), 0, "short queue on the masked link");
  expect_pv(1, uq_index(3, 0), 1, "short queue on a working link");
  run_slots(2);
  expect_plan(3, 1, 1 << 3, 0, 2, 2, 0, "plan with the masked link");
endtask

// xoff of class 0 moves the fill and the reservation to class 1, an OM with
// both classes off takes nothing, and class 0 is reserved first.
task automatic case_xoff();
  int om = K - 1;
  int q0 = uq_index(om, 0);
  int q1 = uq_index(om, 1);
  start_case("xoff class 0", 1);
  set_xoff(om, 1);
  enqueue(0, q0, 10);
  enqueue(0, q1, CMS + 2);
  step_slot();
  step_slot();
  expect_pv(0, q0, 10, "class 0 untouched");
  expect_pv(0, q1, 1, "class 1 after fill and bulk");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 1 << om, om, 0, CMS, "class 1 plan");

  start_case("xoff both classes", 1);
  set_xoff(om, 3);
  enqueue(0, q0, 10);
  step_slot();
  step_slot();
  expect_pv(0, q0, 10, "PV under full xoff");
  expect_int(grants_seen, 0, "grants under full xoff");
  set_xoff(om, 0);
  step_slot();
  step_slot();
  expect_pv(0, q0, 10 - 1 - CMS, "PV once xoff clears");

  start_case("class 0 first", 1);
  enqueue(0, q0, 3);
  enqueue(0, q1, CMS - 1);
  step_slot();
  step_slot();
  expect_pv(0, q0, 0, "class 0 reserved first");
  expect_pv(0, q1, 1, "class 1 gives the rest");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, om, 2, CMS - 2, "mixed plan");
endtask

// Credit from a cut read plan returns to PV and is asked for again.
task automatic case_credit();
  start_case("credit", 1);
  enqueue(0, 2, CMS + 1);
  step_slot();
  step_slot();
  run_slots(1);
  expect_pv(0, 2, 0, "before the plan");
  cut_percent = 100;
  step_slot();
  expect_int(int'(cut[0][2] >= 1), 1, "bench cut part of the plan");
  expect_pv(0, 2, cut[0][2], "credit back in PV");
  cut_percent = 0;
endtask

// ---------------------------------------------------------------- MESSAGE LOSS
// The model does not lose messages, so these cases are checked by hand only.
task automatic lose_setup(input string name, input logic [2:0] kind, input int lane);
  int om = K - 1;
  start_case(name, 0);
  enqueue(0, uq_index(om, 0), CMS + 1);
  inject_next(kind, lane, 0, om, 1);
  step_slot();
  expect_pv(0, uq_index(om, 0), CMS + 1, "reported");
endtask

task automatic case_lost_request();
  int om = K - 1;
  int q = uq_index(om, 0);
  lose_setup("lost request", KIND_REQ, 0);
  step_slot();
  expect_pv(0, q, CMS, "only the fill");
  expect_int(grants_seen, 0, "no grant");
  expect_int(int'(oa_counter_tap[om][2]), 1, "OM parity errors");
  expect_int(oa_parity_pulses[om][0], 1, "OM request parity pulse");
  expect_int(oa_parity_pulses[om][2], 0, "no OM accept parity pulse");
  expect_int(int'(grant_ptr_tap[om]), 0, "grant pointer");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, -1, 0, 0, "direct only");
  expect_int(int'(u_network.injected[0]), 1, "injected requests");
endtask

task automatic case_lost_grant();
  int om = K - 1;
  int q = uq_index(om, 0);
  lose_setup("lost grant", KIND_GNT, 0);
  step_slot();
  expect_pv(0, q, CMS, "no reservation");
  expect_int(int'(ia_counter_tap[0][3]), 1, "IM parity errors");
  expect_int(ia_parity_pulses[0][1], 1, "IM grant parity pulse");
  expect_int(ia_parity_pulses[0][3] + ia_parity_pulses[0][4], 0, "no other IM parity pulse");
  expect_int(int'(grant_ptr_tap[om]), 0, "grant pointer");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, -1, 0, 0, "direct only");
endtask

task automatic case_lost_accept();
  int om = K - 1;
  int q = uq_index(om, 0);
  logic [31:0] value;
  lose_setup("lost accept", KIND_ACC, 0);
  step_slot();
  expect_pv(0, q, 0, "reserved while the confirm is due");
  expect_int(int'(grant_ptr_tap[om]), 0, "no confirm, no pointer move");
  step_slot();
  // The returned cells are seen by the fill of the same phase 0
  expect_pv(0, q, CMS - 1, "reservation returned and filled");
  expect_int(int'(accept_ptr_tap[0]), 0, "accept pointer");
  expect_int(int'(oa_counter_tap[om][1]), 0, "OM confirms");
  expect_int(oa_parity_pulses[om][2], 1, "OM accept parity pulse");
  expect_int(oa_parity_pulses[om][0], 0, "no OM request parity pulse");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, -1, 0, 0, "direct only");
  expect_plan(4, 0, 1 << om, 0, -1, 0, 0, "returned cell on the direct link");
  fork
    begin : registers
      reg_read(1, om, 16'h1008, value);
      expect_int(int'(value), 1, "OA parity error register");
      reg_read(1, om, 16'h1008, value);
      expect_int(int'(value), 1, "OA parity error register kept by a read");
      reg_read(2, 0, 16'h0008, value);
      expect_int(int'(value), 1, "injected accept register");
      reg_write(1, om, 16'h1008);
      reg_read(1, om, 16'h1008, value);
      expect_int(int'(value), 0, "OA parity error register after clear");
      reg_read(2, 0, 16'h0014, value);
      expect_int(int'(value), 0, "injections remaining");
    end
    run_slots(3);
  join
endtask

// The OM confirms and stays idle for the slot, and the IM returns its
// reservation and sends nothing.
task automatic case_lost_confirm();
  int om = K - 1;
  int q = uq_index(om, 0);
  lose_setup("lost confirm", KIND_CNF, 0);
  step_slot();
  expect_int(int'(grant_ptr_tap[om]), 1, "OM moved its pointer on its confirm");
  step_slot();
  expect_pv(0, q, CMS - 1, "reservation returned and filled");
  expect_int(int'(accept_ptr_tap[0]), 0, "IM pointer stays");
  expect_int(int'(ia_counter_tap[0][3]), 1, "IM parity errors");
  expect_int(int'(ia_counter_tap[0][0]), 0, "IM matches");
  expect_int(ia_parity_pulses[0][3], 1, "IM confirm parity pulse");
  expect_int(ia_parity_pulses[0][1], 0, "no IM grant parity pulse");
  expect_int(int'(oa_counter_tap[om][1]), 1, "OM confirms");
  run_slots(2);
  expect_plan(3, 0, 1 << om, 0, -1, 0, 0, "IM sends only the direct cell");
endtask

// A corrupt xoff reads as xoff on both classes for the decisions that see it.
task automatic case_corrupt_xoff();
  int om = K - 1;
  int q = uq_index(om, 0);
  int first = 15;
  int second = 13;
  start_case("corrupt xoff", 0);
  enqueue(0, q, first);
  enqueue(1, q, 3);
  step_slot();
  enqueue(0, q, second);
  inject_next(KIND_XOFF, 0, 0, om, 4);
  step_slot();
  expect_pv(0, q, first - 1 - CMS + second, "slot 1 fill and bulk");
  step_slot();
  // The four corrupt captures are made in slot 2, and the last reaches IM 0
  // at phase 0 of slot 3.
  expect_pv(0, q, first + second - 2 - 2 * CMS, "slot 2 fill and bulk");
  expect_pv(1, q, 1, "other IM after two fills");
  step_slot();
  expect_pv(0, q, first + second - 2 - 2 * CMS, "slot 3 untouched");
  expect_pv(1, q, 0, "other IM filled in slot 3");
  expect_int(int'(ia_counter_tap[0][3]), 4, "IM parity errors");
  expect_int(int'(ia_counter_tap[1][3]), 0, "other IM parity errors");
  expect_int(ia_parity_pulses[0][4], 4, "IM xoff parity pulses");
  expect_int(ia_parity_pulses[1][4], 0, "other IM xoff parity pulses");
  step_slot();
  expect_pv(0, q, first + second - 3 - 3 * CMS, "slot 4 back to normal");
endtask

// An OM out of service takes no request or grant, and its queue heads are discarded one a
// slot through the direct-link plan with direct_drop set, class 0 first.
task automatic case_om_out();
  int om = K - 1;
  int q = uq_index(om, 0);
  start_case("OM out of service", 0);
  set_om_mask(direct_all() & ~(1 << om));
  set_direct_mask(0, direct_all() & ~(1 << om));
  enqueue(0, q, CMS + 1);
  enqueue(0, q + 1, 1);
  step_slot();
  step_slot();
  expect_pv(0, q, CMS, "one head discarded a slot");
  step_slot();
  expect_pv(0, q, CMS - 1, "second discard");
  expect_pv(0, q + 1, 1, "class 1 waits for class 0");
  expect_int(grants_seen, 0, "no grants");
  run_slots(1);
  expect_plan(3, 0, 1 << om, 0, -1, 0, 0, "discard planned for slot 6");
  expect_int(rtl_drop[3][0], 1 << om, "direct_drop for slot 6");
  set_om_mask(direct_all());
  set_direct_mask(0, direct_all());
  run_slots(8);
  expect_pv(0, q, 0, "class 0 gone once back");
  expect_pv(0, q + 1, 0, "class 1 gone once back");
endtask

task automatic run_directed();
  case_single_bulk();
  case_two_lanes(0);
  case_two_lanes(1);
  case_lanes_apart();
  case_eager();
  case_threshold_moves();
  case_direct_down();
  case_xoff();
  case_credit();
  case_lost_request();
  case_lost_grant();
  case_lost_accept();
  case_lost_confirm();
  case_corrupt_xoff();
  case_om_out();
endtask

// ---------------------------------------------------------------- RANDOM TRAFFIC
// Per port Bernoulli or bursty arrivals, half toward a hot OM per IM so that
// bulks are common, with random settings, xoff, cuts and one reset. With
// +inject random messages are lost, which the model cannot follow, so then
// only the buffer checks, the assertions and the final drain judge the run.
task automatic run_random();
  int slots;
  int load_percent;
  bit bursty;
  int ports = CFG.ports_per_module;
  int burst_left[K][MAX_PORTS_PER_MODULE];
  int burst_dest[K][MAX_PORTS_PER_MODULE];
  int match_total;
  bit losses;
  int left;

  if (!$value$plusargs("slots=%d", slots)) slots = 2000;
  if (!$value$plusargs("load=%d", load_percent)) load_percent = 90;
  bursty = $test$plusargs("bursty");
  losses = $test$plusargs("inject");
  start_case(bursty ? "random bursty" : "random bernoulli", !losses);
  cut_percent = 5;
  for (int i = 0; i < K; i++) begin
    for (int p = 0; p < MAX_PORTS_PER_MODULE; p++) burst_left[i][p] = 0;
  end

  for (int s = 0; s < slots; s++) begin
    // Arrivals, held back when the buffer is nearly full
    for (int i = 0; i < K; i++) begin
      int held = 0;
      for (int q = 0; q < IM_QUEUES; q++) held += q_len[i][q];
      if (held + ports > int'(IB_CELLS)) continue;
      for (int p = 0; p < ports; p++) begin
        int om;
        int cls;
        bit arrive;
        if (bursty) begin
          if (burst_left[i][p] == 0 && $urandom_range(99) < load_percent / 8) begin
            burst_left[i][p] = $urandom_range(31, 1);
            burst_dest[i][p] = $urandom_range(1) != 0 ? (i + s / 256) % K : $urandom_range(K - 1);
          end
          arrive = burst_left[i][p] != 0;
          if (arrive) burst_left[i][p]--;
          om = burst_dest[i][p];
        end else begin
          arrive = $urandom_range(99) < load_percent;
          om = $urandom_range(1) != 0 ? (i + s / 256) % K : $urandom_range(K - 1);
        end
        cls = $urandom_range(99) < 30 ? 1 : 0;
        if (arrive) enqueue(i, uq_index(om, cls), 1);
      end
    end

    // Settings
    if (s % 97 == 0) set_mode($urandom_range(1) != 0, $urandom_range(1) != 0);
    if ($urandom_range(99) < 2) begin
      set_cm_mask($urandom_range(9) == 0 ? int'($urandom) & all_cms() : all_cms());
    end
    if ($urandom_range(99) < 2) begin
      int im = $urandom_range(K - 1);
      next_direct[im] = $urandom_range(3) == 0 ? direct_all() & ~(1 << $urandom_range(K - 1)) :
          direct_all();
    end
    if ($urandom_range(99) < 3) begin
      set_xoff($urandom_range(K - 1), $urandom_range(3) == 0 ? $urandom_range(3) : 0);
    end

    if (losses && $urandom_range(99) < 5) begin
      inject_next(3'($urandom_range(5, 1)), $urandom_range(1), $urandom_range(K - 1),
                  $urandom_range(K - 1), $urandom_range(3, 1));
    end

    // Reset in mid-traffic, which also empties the modelled buffers
    if (s == slots / 2) begin
      $display("reset at slot %0d", slot);
      reset_bench();
    end

    step_slot();
  end

  match_total = 0;
  for (int i = 0; i < K; i++) match_total += int'(ia_counter_tap[i][0] + ia_counter_tap[i][1]);
  $display("random: %0d matches since the reset", match_total);
  expect_int(int'(match_total > slots / 8), 1, "bulk matches happen");

  // Drain with every link in service: every queued cell must be planned and
  // every PV must end at zero.
  default_settings();
  set_mode(1, 0);
  cut_percent = 0;
  left = 1;
  for (int s = 0; s < 2000 && left != 0; s++) begin
    step_slot();
    left = 0;
    for (int i = 0; i < K; i++) begin
      for (int q = 0; q < QUEUES; q++) left += q_len[i][q];
    end
  end
  run_slots(8);
  expect_int(left, 0, "cells left after the drain");
  for (int i = 0; i < K; i++) begin
    for (int q = 0; q < QUEUES; q++) expect_pv(i, q, 0, "drained");
  end
endtask
