  // ---------------------------------------------------------------- ARBITRATION TESTS
  typedef enum int {
    ARB_TRAFFIC_NONE,
    ARB_TRAFFIC_CLASSES,
    ARB_TRAFFIC_HOTSPOT,
    ARB_TRAFFIC_ONE_OM
  } arb_traffic_e;

  arb_traffic_e arb_traffic = ARB_TRAFFIC_NONE;
  int hot_om;

  // Class test: a line card per port with a queue per class, class 0 first
  int class_rate[2];  // cells per million slots and port
  int class_pending[P][2];
  int class_offered[2];
  int class_refused;  // class 1 cells the line card could not queue
  localparam int CLASS1_QUEUE = 4;

  // Class test probes at the overloaded OM, over the class window
  localparam int PROBE_RING = 256;
  localparam int PROBE_READY_CYCLES = 24;  // arrival to first beat at zero load, with margin
  bit probe_on = 1'b0;
  longint probe_arrival[P][PROBE_RING];  // cycle of each arrival, by arrival count
  int probe_arrived[P];
  int probe_started[P];
  int probe_beat[P];
  int probe_idle_empty;  // idle cycles with no cell for the port inside the OM
  int probe_idle_pipeline;  // idle cycles with only recent arrivals inside the OM
  int probe_idle_held;  // idle cycles while a cell for the port waited in the OM
  int probe_slots;
  int probe_bulk_slots;
  int probe_direct_cells[2];
  int probe_cm_cells[2];
  longint probe_waiting0[2];  // sum over closed and open slots of class 0 cells at the line cards
  int probe_stall_start;
  int probe_open_slots;  // slots whose links carry class 1 toward the OM
  int probe_open_direct[K+1];  // those slots by direct cells toward the OM
  int probe_open_bulk;

  // Hotspot test
  int cold_port;
  int hot_dest;
  int cold_dest;
  int reserve_cells;
  int shift;
  int own_max[P];
  int shared_excess;  // slots where a hot port held more than the threshold allows
  int shared_worst;

  // One-OM test
  int one_om_budget;

  function automatic bit chance(int per_million);
    return tb_random(1000000) < per_million;
  endfunction

  function automatic int port_occupancy(int p);
    return tb_port_in(p) - port_departed[p];
  endfunction

  // Every hot port against the shared-pool rule. The testbench counts a cell
  // from its last beat at ingress to its last beat on a link, which is up to
  // SLACK cells more than the buffer counts for a port.
  function automatic void hotspot_check();
    localparam int SLACK = 6;
    int used = 0;
    int pool = CFG.ib_cells - N * reserve_cells - N;
    for (int l = 0; l < N; l++) used += port_occupancy(l);
    for (int l = 0; l < N; l++) begin
      int own = port_occupancy(l);
      int limit;
      if (own > own_max[l]) own_max[l] = own;
      if (own <= reserve_cells) continue;
      limit = ((pool - (used > N * SLACK ? used - N * SLACK : 0)) >>> shift) + SLACK + N;
      if (limit < SLACK + N) limit = SLACK + N;
      if (own - reserve_cells > limit) begin
        shared_excess++;
        if (own - reserve_cells - limit > shared_worst) shared_worst = own - reserve_cells - limit;
      end
    end
  endfunction

  function automatic void arb_traffic_slot();
    case (arb_traffic)
      ARB_TRAFFIC_CLASSES: begin
        for (int p = 0; p < P; p++) begin
          if (chance(class_rate[0])) begin
            class_pending[p][0]++;
            class_offered[0]++;
          end
          if (chance(class_rate[1])) begin
            if (class_pending[p][1] < CLASS1_QUEUE) begin
              class_pending[p][1]++;
              class_offered[1]++;
            end else begin
              class_refused++;
            end
          end
          if (tb_line_backlog(p) < 2)
            for (int c = 0; c < 2; c++)
              if (class_pending[p][c] > 0) begin
                class_pending[p][c]--;
                void'(tb_send_cell(p, hot_om * N + tb_random(N), c, FAULT_NONE));
                break;
              end
        end
      end
      ARB_TRAFFIC_HOTSPOT: begin
        for (int l = 0; l < N; l++)
          if (l != cold_port && tb_line_backlog(l) < 2) void'(tb_send_cell(l, hot_dest, 0, FAULT_NONE));
        if (slot_now() % 8 == 0 && tb_line_backlog(cold_port) == 0)
          void'(tb_send_cell(cold_port, cold_dest, 0, FAULT_NONE));
        hotspot_check();
      end
      ARB_TRAFFIC_ONE_OM: begin
        for (int p = 0; p < P; p++)
          if (one_om_budget > 0 && tb_line_backlog(p) == 0 && chance(500000)) begin
            void'(tb_send_cell(p, hot_om * N + tb_random(N), 0, FAULT_NONE));
            one_om_budget--;
          end
      end
      default: ;
    endcase
  endfunction

  function automatic void class_probe_arrival(int link, rsf_tag_t tag);
    int port;
    if (!probe_on || int'(tag.dest_om) != hot_om) return;
    port = hot_om * N;
    for (int l = 0; l < N; l++) if (tag.dest_ports[l]) port = hot_om * N + l;
    probe_arrival[port][probe_arrived[port]%PROBE_RING] = cycle;
    probe_arrived[port]++;
    if (link < CM_IN_FIRST) probe_direct_cells[tag.cls]++;
    else probe_cm_cells[tag.cls]++;
  endfunction

  function automatic void class_probe_slot();
    int bulk = 0;
    int direct = 0;
    bit open = 1'b0;
    if (!probe_on) return;
    for (int i = 0; i < K; i++) begin
      bulk += slot_cm[i][hot_om][0] + slot_cm[i][hot_om][1];
      if (slot_direct_cls[i][hot_om] >= 0) direct++;
      if (slot_direct_cls[i][hot_om] == 1 || slot_cm[i][hot_om][1] > 0) open = 1'b1;
    end
    probe_slots++;
    if (bulk > 0) probe_bulk_slots++;
    for (int p = 0; p < P; p++) probe_waiting0[open] += class_pending[p][0];
    if (open) begin
      probe_open_slots++;
      probe_open_direct[direct]++;
      if (bulk > 0) probe_open_bulk++;
    end
  endfunction

  always @(posedge clk) begin
    if (probe_on)
      for (int p = hot_om * N; p < hot_om * N + N; p++) begin
        if (m_tvalid[p] && m_tready[p]) begin
          if (probe_beat[p] == 0) probe_started[p]++;
          probe_beat[p] = m_tlast[p] ? 0 : probe_beat[p] + 1;
        end else if (probe_beat[p] == 0) begin
          if (probe_arrived[p] <= probe_started[p]) probe_idle_empty++;
          else if (cycle - probe_arrival[p][probe_started[p]%PROBE_RING] < PROBE_READY_CYCLES) probe_idle_pipeline++;
          else probe_idle_held++;
        end
      end
  end

  task automatic read_reg(reg_e which, int index, output int value);
    logic [31:0] data;
    apb_read(24'(tb_reg(which, index)), data);
    value = int'(data);
  endtask

  task automatic write_reg(reg_e which, int index, int value);
    apb_write(24'(tb_reg(which, index)), 32'(value));
  endtask

  task automatic read_sum(reg_e which, int count, output int total);
    int value;
    total = 0;
    for (int index = 0; index < count; index++) begin
      read_reg(which, index, value);
      total += value;
    end
  endtask

  // Matches counted by the arbiters agree with each other and with the links.
  task automatic check_match_counters(test_result result);
    int lane0;
    int lane1;
    int confirms;
    read_sum(REG_IA_LANE0_MATCHES, K, lane0);
    read_sum(REG_IA_LANE1_MATCHES, K, lane1);
    read_sum(REG_OA_CONFIRMS, K, confirms);
    result.check(confirms == lane0 + lane1, $sformatf(
                 "OMs sent %0d confirms, IMs committed %0d on lane 0 and %0d on lane 1", confirms, lane0, lane1));
    result.check(bulks_seen <= lane0 + lane1, $sformatf(
                 "links carried %0d bulks for %0d committed matches", bulks_seen, lane0 + lane1));
    if (!two_iter_used)
      result.check(lane1 == 0, $sformatf("%0d lane 1 commits with one iteration", lane1));
    result_line(result, $sformatf("lane0_matches=%0d lane1_matches=%0d bulks=%0d bulks_short=%0d bulks_with_direct=%0d",
                                  lane0, lane1, bulks_seen, bulks_short, bulks_with_direct));
  endtask

  // ---------------------------------------------------------------- MODE, PATTERN, ARRIVALS
  // +mode, +iters, +pattern=uniform|trans_diagonal|bi_diagonal|spread, +bursty,
  // +load=percent, +slots
  task automatic test_arb_traffic(test_result result);
    int expected[DROP_REASONS];
    string pattern_name = "uniform";
    pattern_e pattern = PATTERN_UNIFORM;
    bit bursty;
    int load_percent;
    int slots;
    void'($value$plusargs("pattern=%s", pattern_name));
    if (!pattern_from_name(pattern_name, pattern)) result.check(1'b0, {"unknown pattern ", pattern_name});
    bursty = $test$plusargs("bursty");
    if (!$value$plusargs("load=%d", load_percent)) load_percent = bursty ? 80 : 90;
    if (!$value$plusargs("slots=%d", slots)) slots = 2000;

    set_mode_from_args();
    clear_link_counts();
    start_traffic(pattern, bursty, real'(load_percent) / 100.0);
    wait_slots(slots);
    drain(2000);
    check_match_counters(result);
    result.check(slots_checked > slots, "the per-slot link checks did not run");
    result_line(result, $sformatf("pattern=%s bursty=%0d load=%0.2f slots=%0d accepted=%0d delivered=%0d drops=%0d",
                                  pattern_name, bursty, real'(load_percent) / 100.0, slots,
                                  tb_count(COUNT_ACCEPTED), tb_count(COUNT_DELIVERED), tb_count(COUNT_LOST)));
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- MATCHINGS AGAINST THE MODEL
  // Cells are held in the IMs by xoff on every OM (OB_XOFF_ON = 0), then
  // released at once. From the release on the arbitration model sees the same
  // queue counts as the input arbiters, so every slot plan of the model must
  // show on the links. A planned cell that is missing was cut by the read
  // plan, which must then have cut the rest of its run, and it is credited back
  // to the model as the input buffer credits it.
  task automatic test_arb_match(test_result result);
    int expected[DROP_REASONS];
    int queued[K][2 * K];
    int per_port;
    int preload = 0;
    int xoff_on;
    int value;
    int first = -1;
    int release_slot = -1;
    string trace[$];  // links and model plans per compared slot, shown on a mismatch
    int start_slot;
    int compared = 0;
    int cuts = 0;
    int mismatches = 0;
    int observed = 0;
    int lane0;
    int lane1;
    int sent_before;
    int sent_after = 0;

    set_mode_from_args();
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'h2);
    tb_set_class_map(2);

    // One lone cell on a direct link teaches the link monitor the slot phase.
    // The fill carries it without a match, so no pointer moves.
    void'(tb_send_cell(0, 0, 0, FAULT_NONE));
    for (int t = 0; t < 64 && tb_count(COUNT_DELIVERED) == 0; t++) wait_slots(1);
    result.check(tb_count(COUNT_DELIVERED) == 1 && bulks_seen == 0, "the lone cell did not leave alone");
    wait_slots(8);
    sent_before = 0;
    for (int l = 0; l < LINKS; l++) sent_before += link_cells[l];

    read_reg(REG_OB_XOFF_ON, 0, xoff_on);
    write_reg(REG_OB_XOFF_ON, 0, 0);
    wait_slots(8);
    for (int j = 0; j < K; j++) begin
      read_reg(REG_OB_XOFF, j, value);
      result.check((value & 3) == 3, $sformatf("OM %0d XOFF reads %0x with OB_XOFF_ON at 0", j, value));
    end

    // queues filled behind xoff
    if (!$value$plusargs("cells=%d", per_port)) per_port = 12;
    for (int i = 0; i < K; i++) for (int q = 0; q < 2 * K; q++) queued[i][q] = 0;
    for (int p = 0; p < P; p++)
      for (int k = 0; k < per_port; k++) begin
        int dest = tb_random(P);
        int cls = tb_random(2);
        void'(tb_send_cell(p, dest, cls, FAULT_NONE));
        queued[p/N][(dest/N)*2+cls]++;
        preload++;
      end
    for (int t = 0; t < 400; t++) begin
      int backlog = 0;
      for (int p = 0; p < P; p++) backlog += tb_line_backlog(p);
      if (backlog == 0) break;
      wait_slots(1);
    end
    wait_slots(40);
    for (int i = 0; i < K; i++) begin
      int held = 0;
      for (int q = 0; q < 2 * K; q++) held += queued[i][q];
      read_reg(REG_IB_QUEUED_CELLS, i, value);
      result.check(value == held, $sformatf("IM %0d holds %0d cells behind xoff, expected %0d", i, value, held));
    end
    for (int l = 0; l < LINKS; l++) sent_after += link_cells[l];
    result.check(sent_after == sent_before, $sformatf("%0d cells crossed links while every OM was in xoff",
                                                     sent_after - sent_before));

    log_slots = 0;
    log_on = 1'b1;
    write_reg(REG_OB_XOFF_ON, 0, xoff_on);
    drain(2000);
    log_on = 1'b0;

    // Slot of the release. The fill and lane 1 of the release slot R send in R + 5.
    // With two iterations lane 2 of R already sends bulks in R + 4.
    for (int t = 0; t < log_slots && first < 0; t++)
      for (int i = 0; i < K; i++)
        for (int j = 0; j < K; j++)
          if (log_direct_cls[t][i][j] >= 0 || log_cm[t][i][j][0] + log_cm[t][i][j][1] > 0) first = t;
    if (first >= 0) release_slot = ctrl_two_iter ? first - 4 : first - 5;
    result.check(release_slot >= 1, $sformatf("first cells in logged slot %0d of %0d", first, log_slots));
    result.check(log_slots < LOG_SLOTS, "the release took longer than the link record");

    if (release_slot >= 1) begin
      // The model runs one slot in xoff before the release, so that iteration 2 of the
      // release slot sees the settings of the slot before, as the arbiters do.
      arb_model_init(K, C);
      arb_model_set_mode(int'(ctrl_eager), int'(ctrl_two_iter));
      for (int j = 0; j < K; j++) arb_model_set_xoff(j, 3);
      for (int i = 0; i < K; i++)
        for (int q = 0; q < 2 * K; q++) if (queued[i][q] > 0) arb_model_enqueue(i, q, queued[i][q]);
      start_slot = release_slot - 1;
      for (int s = start_slot; s + 3 < log_slots && mismatches == 0; s++) begin
        int t = s + 3;
        arb_model_slot();
        if (s == start_slot) for (int j = 0; j < K; j++) arb_model_set_xoff(j, 0);
        compared++;
        trace.push_back($sformatf("slot %0d after release", t - release_slot));
        for (int i = 0; i < K; i++) begin
          int direct_valid = arb_model_plan(i, 0);
          int direct_cls = arb_model_plan(i, 1);
          int bulk_valid = arb_model_plan(i, 3);
          int bulk_om = arb_model_plan(i, 4);
          string links = "";
          if (direct_valid < 0) begin
            direct_valid = 0;
            direct_cls = 0;
            bulk_valid = 0;
          end
          for (int j = 0; j < K; j++) begin
            links = {links, log_direct_cls[t][i][j] < 0 ? " -" : $sformatf(" %0d", log_direct_cls[t][i][j])};
            if (log_cm[t][i][j][0] + log_cm[t][i][j][1] > 0)
              links = {links, $sformatf("/%0d:%0d+%0d", j, log_cm[t][i][j][0], log_cm[t][i][j][1])};
          end
          trace.push_back($sformatf("  IM %0d links%s, model direct %0x class %0x bulk %0s", i, links, direct_valid,
                                    direct_cls, bulk_valid > 0 ? $sformatf("%0d:%0d+%0d", bulk_om, arb_model_plan(i, 5),
                                                                           arb_model_plan(i, 6)) : "none"));
          // A bulk whose OM has no fill in the slot goes on the CMs only.
          for (int j = 0; j < K; j++) begin
            int seen_direct = log_direct_cls[t][i][j];
            for (int c = 0; c < 2; c++) begin
              int plan_direct = ((direct_valid >> j) & 1) != 0 && ((direct_cls >> j) & 1) == c;
              int plan_cm = bulk_valid > 0 && bulk_om == j ? arb_model_plan(i, 5 + c) : 0;
              int got_direct = seen_direct == c;
              int got_cm = log_cm[t][i][j][c];
              int cut = plan_direct + plan_cm - got_direct - got_cm;
              bit ok = got_direct <= plan_direct && got_cm <= plan_cm && !(plan_direct && !got_direct && got_cm > 0);
              observed += got_direct + got_cm;
              if (!ok) begin
                mismatches++;
                result.check(1'b0, $sformatf(
                             "slot %0d after release, IM %0d to OM %0d class %0d: model plans %0d direct and %0d CM cells, links carried %0d and %0d",
                             t - release_slot, i, j, c, plan_direct, plan_cm, got_direct, got_cm));
              end else if (cut > 0) begin
                cuts += cut;
                arb_model_credit(i, j * 2 + c, cut);
              end
            end
          end
        end
      end
      if (mismatches > 0) begin
        $display("release in logged slot %0d, first cells in %0d", release_slot, first);
        foreach (trace[k]) $display("%s", trace[k]);
      end
      for (int i = 0; i < K && mismatches == 0; i++)
        for (int q = 0; q < 2 * K; q++)
          result.check(arb_model_pv(i, q) == 0, $sformatf(
                       "model PV of IM %0d queue %0d is %0d after the drain", i, q, arb_model_pv(i, q)));
      if (mismatches == 0)
        result.check(observed == preload, $sformatf("links carried %0d of %0d cells", observed, preload));
      read_sum(REG_IA_LANE0_MATCHES, K, lane0);
      read_sum(REG_IA_LANE1_MATCHES, K, lane1);
      if (mismatches == 0) begin
        result.check(lane0 == arb_model_lane_commits(0), $sformatf(
                     "LANE0_MATCHES sum %0d, model %0d", lane0, arb_model_lane_commits(0)));
        result.check(lane1 == arb_model_lane_commits(1), $sformatf(
                     "LANE1_MATCHES sum %0d, model %0d", lane1, arb_model_lane_commits(1)));
      end
      if (ctrl_two_iter)
        result.check(arb_model_both_lane_slots() > 0, "no slot had commits on both lanes");
      result_line(result, $sformatf(
                  "cells=%0d slots_compared=%0d mismatches=%0d cuts=%0d lane0_matches=%0d lane1_matches=%0d both_lane_slots=%0d",
                  preload, compared, mismatches, cuts, lane0, lane1, arb_model_both_lane_slots()));
    end
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- MODE CHANGES UNDER LOAD
  task automatic test_mode_change(test_result result);
    int expected[DROP_REASONS];
    int slots;
    int changes = 0;
    int lane1_before;
    int lane1_after;
    // every ordered pair of the four settings once per round
    int order[12] = '{1, 2, 3, 0, 2, 1, 3, 2, 0, 3, 1, 0};
    bit done[4][4];
    int setting = 0;
    int missing = 0;
    longint end_slot;
    if (!$value$plusargs("slots=%d", slots)) slots = 3000;
    for (int a = 0; a < 4; a++) for (int b = 0; b < 4; b++) done[a][b] = a == b;
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    end_slot = slot_now() + slots;
    while (slot_now() < end_slot) begin
      int hold = 80 + tb_random(120);
      int next = order[changes % 12];
      // A change lands just after a slot boundary, at a random phase of the APB access.
      repeat (tb_random(4)) @(posedge clk);
      set_ctrl(next[0], next[1]);
      done[setting][next] = 1'b1;
      setting = next;
      changes++;
      wait_slots(8);
      read_sum(REG_IA_LANE1_MATCHES, K, lane1_before);
      wait_slots(hold);
      read_sum(REG_IA_LANE1_MATCHES, K, lane1_after);
      if (!ctrl_two_iter)
        result.check(lane1_after == lane1_before, $sformatf(
                     "%0d lane 1 commits with one iteration, from slot %0d", lane1_after - lane1_before, slot_now()));
    end
    for (int a = 0; a < 4; a++) for (int b = 0; b < 4; b++) if (!done[a][b]) missing++;
    result.check(missing == 0, $sformatf("%0d changes between settings were never made", missing));
    drain(2000);
    check_match_counters(result);
    result_line(result, $sformatf("changes=%0d slots=%0d delivered=%0d drops=%0d", changes, slots,
                                  tb_count(COUNT_DELIVERED), tb_count(COUNT_LOST)));
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- CLASSES
  // Class 0 at half the line rate and class 1 at the full line rate into every
  // port of one OM. Class 0 keeps its throughput and class 1 takes the rest.
  task automatic test_class_priority(test_result result);
    int expected[DROP_REASONS];
    int warm;
    int window;
    int offered0_start;
    int offered0;
    int out[2] = '{0, 0};
    int xoff_seen[2] = '{0, 0};
    int samples = 0;
    int threshold = 48;
    int reserve = 16;
    int pool_shift = 1;
    int seed_base = 100;
    real ratio0;
    real busy;
    real busy_target;
    if (!$value$plusargs("slots=%d", window)) window = 3000;
    // The input buffers take about 1.5 ib_cells slots to fill with class 1 up
    // to the admission limit, and class 0 backs up at the line cards while they
    // do, so the window opens after that.
    warm = 2 * CFG.ib_cells;
    set_mode_from_args();
    hot_om = K - 1;
    apb_write(24'(tb_reg(REG_CLASS_MAP, 0)), 32'h2);
    tb_set_class_map(2);
    // class 1 xoff from its own occupancy, well before the buffer reserve
    write_reg(REG_OB_XOFF_ON, 0, threshold);
    write_reg(REG_OB_XOFF_OFF, 0, threshold / 2);
    write_reg(REG_IB_RESERVE, 0, reserve);
    write_reg(REG_IB_SHIFT, 0, pool_shift);

    class_rate[0] = 500000 * N / P;
    class_rate[1] = 1000000 * N / P;
    for (int p = 0; p < P; p++) class_pending[p] = '{0, 0};
    class_offered = '{0, 0};
    class_refused = 0;
    arb_traffic = ARB_TRAFFIC_CLASSES;
    wait_slots(warm);

    offered0_start = class_offered[0];
    for (int p = 0; p < P; p++) class_out[p] = '{0, 0};
    probe_arrived = '{default: 0};
    probe_started = '{default: 0};
    probe_beat = '{default: 0};
    probe_waiting0 = '{0, 0};
    probe_stall_start = 0;
    for (int p = 0; p < P; p++) probe_stall_start += stall_seen[p];
    probe_open_direct = '{default: 0};
    probe_on = 1'b1;
    class_window_start = slot_now();
    class_window_end = slot_now() + window;
    while (slot_now() < class_window_end) begin
      int value;
      wait_slots(20);
      read_reg(REG_OB_XOFF, hot_om, value);
      samples++;
      for (int c = 0; c < 2; c++) if ((value >> c) & 1) xoff_seen[c]++;
    end
    probe_on = 1'b0;
    offered0 = class_offered[0] - offered0_start;
    for (int l = 0; l < N; l++)
      for (int c = 0; c < 2; c++) out[c] += class_out[hot_om*N+l][c];

    // line cards empty their queues before the drain
    class_rate = '{0, 0};
    for (int t = 0; t < 4000; t++) begin
      int pending = 0;
      for (int p = 0; p < P; p++) pending += class_pending[p][0] + class_pending[p][1];
      if (pending == 0) break;
      wait_slots(1);
    end
    arb_traffic = ARB_TRAFFIC_NONE;
    drain(2000);

    // The ports are not busy all the time. xoff follows the class 1 count of the
    // whole OM, so while that count falls from OB_XOFF_OFF through the nine slots
    // before new cells are counted, some ports run out of class 1 cells. While
    // xoff is on, the IMs are full of class 1 and class 0 waits at the line
    // cards. The target is the lowest of eight runs of the C model, less 0.01.
    busy_target = 1.0;
    for (int s = 0; s < 8; s++) begin
      real modelled = tb_class_busy_model(K, N, C, threshold, threshold / 2, 0.5, 1.0, CLASS1_QUEUE, CFG.ib_cells,
                                          reserve, pool_shift, warm, warm + window, seed_base + s);
      if (modelled < busy_target) busy_target = modelled;
    end
    busy_target -= 0.01;

    ratio0 = real'(out[0]) / real'(offered0);
    busy = real'(out[0] + out[1]) / real'(N * window);
    result.figure("class 0 delivered/offered at the overloaded OM (target 1 +- 0.02)", $sformatf("%0.4f", ratio0),
                  ratio0 >= 0.98 && ratio0 <= 1.02);
    result.figure($sformatf("output ports of the overloaded OM busy (target at least %0.4f)", busy_target),
                  $sformatf("%0.4f", busy), busy >= busy_target);
    result.check(xoff_seen[1] > 0, "class 1 never went into xoff at the overloaded OM");
    result_line(result, $sformatf(
                "slots=%0d class0_offered=%0d class0_delivered=%0d class1_delivered=%0d class0_ratio=%0.4f busy=%0.4f busy_target=%0.4f xoff_samples=%0d xoff0=%0d xoff1=%0d line_card_refused=%0d",
                window, offered0, out[0], out[1], ratio0, busy, busy_target, samples, xoff_seen[0], xoff_seen[1], class_refused));
    begin
      int stalls = -probe_stall_start;
      for (int p = 0; p < P; p++) stalls += stall_seen[p];
      result_line(result, $sformatf(
                  "probe_slots=%0d bulk_slots=%0d direct_cells=%0d/%0d cm_cells=%0d/%0d idle_empty=%0d idle_pipeline=%0d idle_held=%0d ingress_stall=%0.3f",
                  probe_slots, probe_bulk_slots, probe_direct_cells[0], probe_direct_cells[1], probe_cm_cells[0],
                  probe_cm_cells[1], probe_idle_empty, probe_idle_pipeline, probe_idle_held,
                  real'(stalls) / real'(4 * P * window)));
    end
    begin
      string histogram = "";
      for (int d = 0; d <= K; d++) histogram = {histogram, $sformatf(" %0d", probe_open_direct[d])};
      result_line(result, $sformatf(
                  "open_slots=%0d open_bulk=%0d open_by_direct_cells=%s class0_waiting_closed=%0.2f class0_waiting_open=%0.2f",
                  probe_open_slots, probe_open_bulk, histogram,
                  real'(probe_waiting0[0]) / real'(probe_slots > probe_open_slots ? probe_slots - probe_open_slots : 1),
                  real'(probe_waiting0[1]) / real'(probe_open_slots > 0 ? probe_open_slots : 1)));
    end
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- INGRESS ADMISSION
  // Ports 0 to n-1 of IM 0 except one flood one output port. The cold port of
  // IM 0 sends a cell every eight slots elsewhere and must never be held back,
  // every hot port gets at least its reservation, and no hot port holds more
  // shared cells than the dynamic threshold allows. Refused cells wait at the
  // line card, and each cycle of waiting is counted in STALL_CYCLES.
  task automatic test_admission(test_result result);
    int expected[DROP_REASONS];
    int slots;
    int value;
    int queued_max = 0;
    int pool;
    int cold_stall;
    if (!$value$plusargs("slots=%d", slots)) slots = 2500;
    if (!$value$plusargs("cold=%d", cold_port)) cold_port = N - 1;
    if (!$value$plusargs("reserve=%d", reserve_cells)) reserve_cells = 16;
    if (!$value$plusargs("shift=%d", shift)) shift = 1;
    set_mode_from_args();
    write_reg(REG_IB_RESERVE, 0, reserve_cells);
    write_reg(REG_IB_SHIFT, 0, shift);
    // a small OM share, so the backlog builds in IM 0
    write_reg(REG_OB_XOFF_ON, 0, 32);
    write_reg(REG_OB_XOFF_OFF, 0, 16);
    write_reg(REG_OB_PORT_XOFF_ON, 0, 32);
    wait_slots(2);
    for (int p = 0; p < P; p++) begin
      write_reg(REG_IN_STALL_CYCLES, p, 0);
      stall_seen[p] = 0;
      own_max[p] = 0;
    end
    hot_dest = N;
    cold_dest = (2 % K) * N + 1;
    shared_excess = 0;
    shared_worst = 0;
    arb_traffic = ARB_TRAFFIC_HOTSPOT;
    for (int t = 0; t < slots; t += 50) begin
      wait_slots(50);
      read_reg(REG_IB_QUEUED_CELLS, 0, value);
      if (value > queued_max) queued_max = value;
      result.check(value <= CFG.ib_cells, $sformatf("IM 0 holds %0d cells", value));
    end
    arb_traffic = ARB_TRAFFIC_NONE;
    drain(4000);

    pool = CFG.ib_cells - N * reserve_cells - N;
    for (int l = 0; l < N; l++) begin
      if (l == cold_port) continue;
      result.check(own_max[l] >= reserve_cells, $sformatf(
                   "hot port %0d held at most %0d cells, below its reservation of %0d", l, own_max[l], reserve_cells));
    end
    result.check(shared_excess == 0, $sformatf(
                 "hot ports held more shared cells than the dynamic threshold in %0d slots, worst by %0d cells",
                 shared_excess, shared_worst));
    for (int p = 0; p < P; p++) begin
      read_reg(REG_IN_STALL_CYCLES, p, value);
      result.check(value == stall_seen[p], $sformatf(
                   "port %0d STALL_CYCLES reads %0d, tvalid waited on tready for %0d cycles", p, value, stall_seen[p]));
    end
    cold_stall = stall_seen[cold_port];
    result.check(cold_stall == 0, $sformatf("cold port %0d was held back for %0d cycles", cold_port, cold_stall));
    result.check(stall_seen[(cold_port + 1) % N] > 0, "the hot ports were never held back");
    result_line(result, $sformatf(
                "slots=%0d reserve=%0d shift=%0d pool=%0d ib_queued_max=%0d hot_own_max=%0d cold_stall_cycles=%0d hot_stall_cycles=%0d threshold_excess_slots=%0d",
                slots, reserve_cells, shift, pool, queued_max, own_max[(cold_port + 1) % N], cold_stall,
                stall_seen[(cold_port + 1) % N], shared_excess));
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- OM XOFF
  // Every source sends to the ports of one OM while those ports are stalled.
  // xoff rises, the OM grants nothing and no cell moves toward it, and after
  // the release xoff falls and every cell leaves.
  task automatic test_om_xoff(test_result result);
    int expected[DROP_REASONS];
    int value;
    longint rise = -1;
    longint fall = -1;
    longint released;
    int queued_at_rise = 0;
    int grants_before;
    int grants_after;
    int toward_before = 0;
    int toward_after = 0;
    int drops;
    set_mode_from_args();
    hot_om = K / 2;
    ready_mode = 2;
    for (int l = 0; l < N; l++) stalled_ports[hot_om*N+l] = 1'b1;
    one_om_budget = CFG.ob_cells + CFG.ib_cells / 2;
    arb_traffic = ARB_TRAFFIC_ONE_OM;

    for (int t = 0; t < 3000 && rise < 0; t += 2) begin
      wait_slots(2);
      read_reg(REG_OB_XOFF, hot_om, value);
      if ((value & 1) != 0) begin
        rise = slot_now();
        read_reg(REG_OB_QUEUED_CELLS, hot_om, queued_at_rise);
      end
    end
    result.check(rise >= 0, "xoff of the stalled OM never rose");
    for (int t = 0; t < 3000 && one_om_budget > 0; t++) wait_slots(1);
    wait_slots(40);

    read_reg(REG_OB_XOFF, hot_om, value);
    result.check((value & 1) != 0, $sformatf("xoff of the stalled OM reads %0x with its ports stalled", value));
    read_reg(REG_OA_GRANTS, hot_om, grants_before);
    for (int i = 0; i < K; i++) toward_before += direct_tx_cells(i, hot_om) + cm_pair_cells[i][hot_om];
    wait_slots(100);
    read_reg(REG_OA_GRANTS, hot_om, grants_after);
    for (int i = 0; i < K; i++) toward_after += direct_tx_cells(i, hot_om) + cm_pair_cells[i][hot_om];
    result.check(grants_after == grants_before, $sformatf(
                 "OM %0d sent %0d grants in xoff", hot_om, grants_after - grants_before));
    result.check(toward_after == toward_before, $sformatf(
                 "%0d cells went toward OM %0d in xoff", toward_after - toward_before, hot_om));
    read_reg(REG_OB_QUEUED_CELLS, hot_om, value);
    result.check(value <= CFG.ob_cells, $sformatf("OM %0d holds %0d cells", hot_om, value));

    stalled_ports = '0;
    released = slot_now();
    for (int t = 0; t < 4000 && fall < 0; t += 2) begin
      wait_slots(2);
      read_reg(REG_OB_XOFF, hot_om, value);
      if ((value & 3) == 0) fall = slot_now();
    end
    result.check(fall >= 0, "xoff of the OM never fell after the release");
    arb_traffic = ARB_TRAFFIC_NONE;
    drain(4000);
    ready_mode = 0;
    read_reg(REG_OB_PLACEMENT_DROPS, hot_om, drops);
    result.check(drops == 0, $sformatf("OM %0d dropped %0d cells for lack of a start", hot_om, drops));
    result_line(result, $sformatf(
                "om=%0d xoff_rise_slot=%0d queued_at_rise=%0d grants_in_xoff=%0d cells_toward_om_in_xoff=%0d xoff_fall_after=%0d placement_drops=%0d",
                hot_om, rise, queued_at_rise, grants_after - grants_before, toward_after - toward_before,
                fall - released, drops));
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- SETTINGS SWEEP
  // y steps from C down to 0 (or stays at +y), and at each y every pattern runs
  // under the four mode and iteration settings in turn for +hold slots. Every
  // change is made under load, and each step is checked once the settings of
  // the matches in flight have passed.
  function automatic int sweep_mask(int y);
    int order[8];
    int mask = 0;
    for (int c = 0; c < C; c++) order[c] = c;
    for (int c = C - 1; c > 0; c--) begin
      int other = tb_random(c + 1);
      int swap = order[c];
      order[c] = order[other];
      order[other] = swap;
    end
    for (int c = 0; c < y; c++) mask |= 1 << order[c];
    return mask;
  endfunction

  task automatic test_arb_sweep(test_result result);
    int expected[DROP_REASONS];
    pattern_e patterns[4] = '{PATTERN_UNIFORM, PATTERN_TRANS_DIAGONAL, PATTERN_BI_DIAGONAL, PATTERN_SPREAD};
    int ys[$];
    int one_y;
    int hold;
    int load_percent;
    int steps = 0;
    int cm_steps = 0;
    int direct_steps = 0;
    int bulks_at_y = 0;
    int short_at_y = 0;
    if (!$value$plusargs("hold=%d", hold)) hold = 40;
    if (!$value$plusargs("load=%d", load_percent)) load_percent = 90;
    if ($value$plusargs("y=%d", one_y)) ys.push_back(one_y);
    else for (int y = C; y >= 0; y--) ys.push_back(y);

    set_ctrl(1'b0, 1'b0);
    clear_link_counts();
    start_traffic(PATTERN_UNIFORM, 1'b0, real'(load_percent) / 100.0);
    wait_slots(40);

    foreach (ys[k]) begin
      int y = ys[k];
      int mask = sweep_mask(y);
      set_cm_mask(mask);
      for (int q = 0; q < 4; q++)
        for (int s = 0; s < 4; s++) begin
          // the order turns round at every y, so y changes in both modes
          int setting = k % 2 == 0 ? s : 3 - s;
          int cm_before[8];
          int lane0_before;
          int lane1_before;
          int grants_before;
          int lane0;
          int lane1;
          int grants;
          int delivered_before;
          int bulks_before;
          int short_before;
          int cm_cells = 0;
          start_traffic(patterns[(q + k) % 4], 1'b0, real'(load_percent) / 100.0);
          set_ctrl(setting[1], setting[0]);
          wait_slots(8);

          for (int c = 0; c < C; c++) cm_before[c] = cm_in_cells(c);
          read_sum(REG_IA_LANE0_MATCHES, K, lane0_before);
          read_sum(REG_IA_LANE1_MATCHES, K, lane1_before);
          read_sum(REG_OA_GRANTS, K, grants_before);
          delivered_before = tb_count(COUNT_DELIVERED);
          bulks_before = bulks_seen;
          short_before = bulks_short;
          wait_slots(hold);
          read_sum(REG_IA_LANE0_MATCHES, K, lane0);
          read_sum(REG_IA_LANE1_MATCHES, K, lane1);
          read_sum(REG_OA_GRANTS, K, grants);
          lane0 -= lane0_before;
          lane1 -= lane1_before;
          grants -= grants_before;

          for (int c = 0; c < C; c++) begin
            cm_cells += cm_in_cells(c) - cm_before[c];
            if (!mask[c])
              result.check(cm_in_cells(c) == cm_before[c], $sformatf(
                           "y = %0d, %s: CM %0d out of the mask took %0d cells", y, mode_fields(), c,
                           cm_in_cells(c) - cm_before[c]));
          end
          if (y == 0) begin
            result.check(grants == 0 && lane0 + lane1 == 0, $sformatf(
                         "y = 0, %s: %0d grants, %0d lane 0 and %0d lane 1 commits", mode_fields(), grants, lane0,
                         lane1));
            result.check(cm_cells == 0, $sformatf("y = 0, %s: %0d cells on the CMs", mode_fields(), cm_cells));
          end
          if (!ctrl_two_iter)
            result.check(lane1 == 0, $sformatf("y = %0d, %s: %0d lane 1 commits", y, mode_fields(), lane1));
          result.check(tb_count(COUNT_DELIVERED) > delivered_before, $sformatf(
                       "y = %0d, %s, pattern %0d: no cell left in %0d slots", y, mode_fields(),
                       patterns[(q + k) % 4], hold));
          if (y > 0 && !ctrl_eager) begin
            bulks_at_y += bulks_seen - bulks_before;
            short_at_y += bulks_short - short_before;
          end
          if (cm_cells > 0) cm_steps++;
          else direct_steps++;
          steps++;
        end
    end

    // back to every CM for the drain
    set_cm_mask((1 << C) - 1);
    wait_slots(8);
    drain(2000);
    check_match_counters(result);
    if (ys.size() > 1 || ys[0] > 0) result.check(cm_steps > 0, "no step carried cells on the CMs");
    result_line(result, $sformatf(
                "ys=%0d hold=%0d load=%0.2f steps=%0d cm_steps=%0d direct_only_steps=%0d threshold_bulks=%0d threshold_short=%0d accepted=%0d delivered=%0d",
                ys.size(), hold, real'(load_percent) / 100.0, steps, cm_steps, direct_steps, bulks_at_y, short_at_y,
                tb_count(COUNT_ACCEPTED), tb_count(COUNT_DELIVERED)));
    no_drops(expected);
    finish(result, expected);
  endtask

  // ---------------------------------------------------------------- DISPATCH
  task automatic run_arb_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      "arb_traffic": test_arb_traffic(result);
      "arb_match": test_arb_match(result);
      "mode_change": test_mode_change(result);
      "arb_sweep": test_arb_sweep(result);
      "class_priority": test_class_priority(result);
      "admission": test_admission(result);
      "om_xoff": test_om_xoff(result);
      default: found = 1'b0;
    endcase
  endtask
