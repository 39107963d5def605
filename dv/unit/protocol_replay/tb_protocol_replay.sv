// Replays one protocol counterexample trace against the arbiters and the control network.
// verilator lint_off UNUSEDSIGNAL
// Bench helpers take int arguments that carry small indices.
module tb_protocol_replay;
  import rsf_pkg::*;

  localparam rsf_cfg_t CFG = RSF_CFG_LAYOUT;
  localparam int K = CFG.modules;
  localparam int MAX_EVENTS = 256;
  localparam int MAX_PROBES = 64;
  localparam int TRACE_IM = 0;  // the arbiter under test
  localparam logic [3:0] IA_UNIT = 4'h1;
  localparam int PV_OFFSET = 'h100;
  localparam int LANE0_MATCHES = 'h000;
  localparam int LANE1_MATCHES = 'h004;

  typedef struct packed {
    logic             load;
    logic [2:0]       kind;
    logic             lane;
    logic [MOD_W-1:0] im;
    logic [MOD_W-1:0] om;
    logic [15:0]      count;
  } inject_t;

  // ---------------------------------------------------------------- DESIGN
  logic clk;
  logic rst_n;
  logic [1:0] phase;
  rsf_ctrl_t ctrl;
  rsf_mask_t mask;

  rsf_queue_counts_t enq_counts[K];
  logic credit_valid[K];
  rsf_queue_counts_t credit[K];
  logic plan_valid[K];
  rsf_plan_t plan[K];

  rsf_req_msg_t im_req[K][LANES][K];
  rsf_req_msg_t om_req[K][LANES][K];
  rsf_ack_msg_t om_gnt[K][LANES][K];
  rsf_ack_msg_t im_gnt[K][LANES][K];
  rsf_ack_msg_t im_acc[K][LANES][K];
  rsf_ack_msg_t om_acc[K][LANES][K];
  rsf_ack_msg_t om_cnf[K][LANES][K];
  rsf_ack_msg_t im_cnf[K][LANES][K];
  rsf_ack_msg_t oa_gnt[K][LANES][K];  // what the output arbiters would send
  rsf_ack_msg_t oa_cnf[K][LANES][K];
  logic [NUM_CLASSES-1:0] om_xoff[K];
  rsf_xoff_msg_t im_xoff[K][K];

  rsf_reg_req_t ia_reg_req[K];
  rsf_reg_rsp_t ia_reg_rsp[K];
  rsf_reg_req_t oa_reg_req[K];
  rsf_reg_rsp_t oa_reg_rsp[K];
  rsf_reg_req_t cn_reg_req;
  rsf_reg_rsp_t cn_reg_rsp;

  logic mc_head_valid[NUM_CLASSES];
  logic [7:0] mc_head_oms[NUM_CLASSES];
  logic [4:0] ia_parity[K];
  logic [4:0] oa_parity[K];

  assign mc_head_valid = '{default: 1'b0};
  assign mc_head_oms   = '{default: 8'h00};

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  for (genvar i = 0; i < K; i++) begin : g_im
    rsf_input_arbiter #(
        .CFG(CFG)
    ) u_ia (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .im_index_i     (MOD_W'(i)),
        .phase_i        (phase),
        .ctrl_i         (ctrl),
        .mask_i         (mask),
        .enq_counts_i   (enq_counts[i]),
        .plan_valid_o   (plan_valid[i]),
        .plan_o         (plan[i]),
        .credit_valid_i (credit_valid[i]),
        .credit_i       (credit[i]),
        .req_o          (im_req[i]),
        .gnt_i          (im_gnt[i]),
        .acc_o          (im_acc[i]),
        .cnf_i          (im_cnf[i]),
        .xoff_i         (im_xoff[i]),
        .mc_head_valid_i(mc_head_valid),
        .mc_head_oms_i  (mc_head_oms),
        .reg_req_i      (ia_reg_req[i]),
        .reg_rsp_o      (ia_reg_rsp[i]),
        .parity_error_o (ia_parity[i])
    );
  end

  for (genvar j = 0; j < K; j++) begin : g_om
    logic xoff[NUM_CLASSES];
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign xoff[c] = om_xoff[j][c];
    end

    rsf_output_arbiter #(
        .CFG(CFG)
    ) u_oa (
        .clk_i         (clk),
        .rst_ni        (rst_n),
        .om_index_i    (MOD_W'(j)),
        .phase_i       (phase),
        .ctrl_i        (ctrl),
        .mask_i        (mask),
        .req_i         (om_req[j]),
        .gnt_o         (oa_gnt[j]),
        .acc_i         (om_acc[j]),
        .cnf_o         (oa_cnf[j]),
        .xoff_i        (xoff),
        .reg_req_i     (oa_reg_req[j]),
        .reg_rsp_o     (oa_reg_rsp[j]),
        .parity_error_o(oa_parity[j])
    );
  end

  rsf_control_network #(
      .CFG     (CFG),
      .inject_t(inject_t)
  ) u_network (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .im_req_i (im_req),
      .om_req_o (om_req),
      .om_gnt_i (om_gnt),
      .im_gnt_o (im_gnt),
      .im_acc_i (im_acc),
      .om_acc_o (om_acc),
      .om_cnf_i (om_cnf),
      .im_cnf_o (im_cnf),
      .om_xoff_i(om_xoff),
      .im_xoff_o(im_xoff),
      .inject_i ('0),
      .reg_req_i(cn_reg_req),
      .reg_rsp_o(cn_reg_rsp)
  );

  // ---------------------------------------------------------------- TRACE
  typedef struct {
    int    slot;
    int    phase;
    int    lane;  // 1 or 2, 0 outside the exchange
    string message;
    string who;
    string value;
    int    im;
    int    om;
    int    number;  // value as a number, -1 when it is a word
    int    line;
    bit    flipped;  // expected value changed on purpose
  } event_t;

  event_t events[MAX_EVENTS];
  int event_count;
  int last_slot;
  string trace_name;
  int errors;
  int checks;
  bit evaluated[MAX_EVENTS];
  int flip_line;
  int flip_failures;

  import "DPI-C" function int trace_files(input string pattern);
  import "DPI-C" function string trace_file(input int index);

  function automatic void fail(string what);
    errors++;
    $display("ERROR %s: %s", trace_name, what);
  endfunction

  // Every check of a trace line goes through here. A line whose expected value was changed with
  // +flip must fail, which shows that its check can fail at all.
  function automatic void judge(int k, bit ok, string what);
    checks++;
    evaluated[k] = 1'b1;
    if (ok) return;
    if (events[k].flipped) begin
      flip_failures++;
      $display("flipped %s: %s", trace_name, what);
    end else begin
      fail(what);
    end
  endfunction

  function automatic bit checked_message(string message);
    return message inside {"request", "grant", "accept", "confirm", "commit", "fill", "reserve", "read",
                           "credit", "pv"};
  endfunction

  function automatic int wanted_count(int k);
    return events[k].number + int'(events[k].flipped);
  endfunction

  function automatic bit wanted_bit(bit value, int k);
    return value ^ events[k].flipped;
  endfunction

  function automatic int digit_after(string text, string key);
    for (int k = 0; k + key.len() < text.len(); k++)
    if (text.substr(k, k + key.len() - 1) == key) return text.getc(k + key.len()) - "0";
    return -1;
  endfunction

  task automatic read_trace(string path);
    int fd;
    string line;
    int number = 0;
    fd = $fopen(path, "r");
    event_count = 0;
    last_slot = 0;
    if (fd == 0) begin
      fail({"cannot open ", path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      event_t e;
      string lane;
      int fields;
      number++;
      if (line.len() == 0 || line.getc(0) == "#" || line.getc(0) == "\n") continue;
      fields = $sscanf(line, "%d %d %s %s %s %s", e.slot, e.phase, lane, e.message, e.who, e.value);
      if (fields != 6) begin
        fail($sformatf("line %0d does not have six fields", number));
        continue;
      end
      e.lane = lane == "-" ? 0 : lane.atoi();
      e.line = number;
      e.flipped = 1'b0;
      e.im = digit_after(e.who, "IM");
      e.om = digit_after(e.who, "OM");
      if (e.om < 0) e.om = digit_after(e.who, ".Q");
      if (e.value.len() > 2 && e.value.substr(0, 1) == "OM") e.om = e.value.getc(2) - "0";
      e.number = (e.value.getc(0) >= "0" && e.value.getc(0) <= "9") ? e.value.atoi() : -1;
      if (!(e.message inside {"request", "grant", "accept", "confirm", "commit", "arrive", "fill", "reserve",
                              "read", "credit", "pv", "full", "mode", "y", "iterations", "direct"}))
        fail($sformatf("line %0d: message %s has no place on the arbiter ports", number, e.message
             ));
      if (e.slot > last_slot) last_slot = e.slot;
      if (event_count < MAX_EVENTS) events[event_count++] = e;
    end
    $fclose(fd);
    if (event_count == 0) fail("trace has no events");
  endtask

  function automatic string where(event_t e);
    return $sformatf("line %0d (%0d/%0d %s %s %s)", e.line, e.slot, e.phase, e.message, e.who,
                     e.value);
  endfunction

  // ---------------------------------------------------------------- REGISTER PROBES
  // A register read of the arbiter under test in one cycle returns the value
  // in that cycle, before its updates. A counter or PV after the updates of
  // phase p is read in phase p + 1.
  typedef struct {
    int cycle;
    int offset;
    int value;
    bit done;
  } probe_t;

  probe_t probes[MAX_PROBES];
  int probe_count;

  function automatic int cycle_of(int slot, int phase);
    return 4 * slot + phase;
  endfunction

  function automatic int add_probe(int cycle, int offset, string why);
    for (int k = 0; k < probe_count; k++)
    if (probes[k].cycle == cycle) begin
      if (probes[k].offset == offset) return k;
      fail({"two register reads fall in one cycle, the trace cannot be mapped: ", why});
      return -1;
    end
    if (probe_count == MAX_PROBES) return -1;
    probes[probe_count] = '{cycle: cycle, offset: offset, value: 0, done: 1'b0};
    return probe_count++;
  endfunction

  // ---------------------------------------------------------------- MAPPING
  // Phase of the design step that carries each trace event. The input buffer
  // reports arrivals and credits in phase 3 only, reservations are taken in
  // phase 2, and fills and commits in phase 0.
  function automatic int design_phase(event_t e);
    case (e.message)
      "arrive", "credit": return 3;
      "reserve": return 2;
      "fill", "commit": return 0;
      default: return e.phase;
    endcase
  endfunction

  // Probe pairs per check: [k][0] before, [k][1] after, -1 unused
  int check_probe[MAX_EVENTS][2];

  task automatic plan_probes();
    probe_count = 0;
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      check_probe[k] = '{-1, -1};
      case (e.message)
        "pv": begin
          int settled = e.phase;
          for (int n = 0; n < event_count; n++)
          if (events[n].slot == e.slot && events[n].phase <= e.phase && events[n].im == e.im &&
                events[n].message != "pv" && design_phase(
                  events[n]
              ) > settled)
            settled = design_phase(events[n]);
          check_probe[k][1] =
              add_probe(cycle_of(e.slot, settled) + 1, PV_OFFSET + 8 * e.om, where(e));
        end
        "reserve": begin
          check_probe[k][0] = add_probe(cycle_of(e.slot, 1), PV_OFFSET + 8 * e.om, where(e));
          check_probe[k][1] = add_probe(cycle_of(e.slot, 3), PV_OFFSET + 8 * e.om, where(e));
        end
        "commit": begin
          if (e.who.len() <= 3) begin
            int offset = e.lane == 1 ? LANE0_MATCHES : LANE1_MATCHES;
            check_probe[k][0] = add_probe(cycle_of(e.slot - 1, 3), offset, where(e));
            check_probe[k][1] = add_probe(cycle_of(e.slot, 2), offset, where(e));
          end
        end
        default: ;
      endcase
    end
  endtask

  // ---------------------------------------------------------------- INPUT BUFFER OF IM 0
  // Binds each plan to the run of its queue, as the read plan does: the direct
  // cell when the fill took it, then the CM cells on the CMs in service, cut
  // at the first cell whose bank group is full or that has no link.
  int credit_due[IM_QUEUES];
  int read_of_slot[K];
  int credit_of_slot[K];
  bit plan_seen;
  rsf_plan_t plan_of_slot;

  task automatic bind_plan(int slot);
    int cms_up = 0;
    for (int c = 0; c < CFG.cms; c++) if (mask.cm[c]) cms_up++;
    for (int q = 0; q < IM_QUEUES; q++) credit_due[q] = 0;
    for (int j = 0; j < K; j++) begin
      int run = 0;
      int full_at = -1;
      int taken = 0;
      bit direct = plan_valid[TRACE_IM] && plan[TRACE_IM].direct_valid[j] && !plan[TRACE_IM].direct_cls[j];
      int bulk = plan_valid[TRACE_IM] && plan[TRACE_IM].bulk_valid && int'(plan[TRACE_IM].bulk_om) == j ?
          int'(plan[TRACE_IM].bulk_count[0]) : 0;
      for (int k = 0; k < event_count; k++)
      if (events[k].message == "full" && events[k].slot == slot && events[k].om == j)
        full_at = events[k].number;
      run = int'(direct) + bulk;
      for (int position = 0; position < run; position++) begin
        bit has_link = direct && position == 0 ? mask.direct[TRACE_IM][j] : position - int'(direct) < cms_up;
        if (position == full_at || !has_link) break;
        taken++;
      end
      read_of_slot[j]   = taken;
      credit_of_slot[j] = run - taken;
      credit_due[2*j]   = run - taken;
    end
  endtask

  // ---------------------------------------------------------------- SETTINGS
  bit setting_eager;
  bit setting_two_iter;
  int setting_y;
  logic [K-1:0][K-1:0] setting_direct;
  rsf_ctrl_t next_ctrl;
  rsf_mask_t next_mask;

  task automatic apply_settings(int slot);
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      if (e.slot != slot || e.who != "fabric" && e.message != "direct") continue;
      case (e.message)
        "mode": setting_eager = e.value == "eager";
        "iterations": setting_two_iter = e.number == 2;
        "y": setting_y = e.number;
        "direct": setting_direct[e.im][e.om] = e.number != 0;
        default: fail({"unknown setting at ", where(e)});
      endcase
    end
    next_ctrl = '0;
    next_ctrl.eager = setting_eager;
    next_ctrl.two_iter = setting_two_iter;
    next_mask = '0;
    next_mask.cm = MAX_CMS'((1 << setting_y) - 1);
    next_mask.om = MAX_MODULES'((1 << K) - 1);
    for (int i = 0; i < K; i++)
      for (int j = 0; j < K; j++) next_mask.direct[i][j] = setting_direct[i][j];
    ctrl <= next_ctrl;
    mask <= next_mask;
  endtask

  // ---------------------------------------------------------------- CHECKS
  task automatic expect_bit(int k, logic seen);
    judge(k, seen == wanted_bit(events[k].number != 0, k), $sformatf(
          "%s: %s", where(events[k]), seen ? "sent" : "not sent"));
  endtask

  // The output side is driven as the trace lists it, and every driven grant
  // and confirm must also be one the output arbiter sends on its own.
  task automatic drive_output_side(int slot, int phase_next);
    for (int j = 0; j < K; j++)
      for (int l = 0; l < LANES; l++)
        for (int i = 0; i < K; i++) begin
          om_gnt[j][l][i] <= '0;
          om_cnf[j][l][i] <= '0;
        end
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      if (e.slot != slot || e.phase != phase_next || e.number != 1 || e.lane == 0) continue;
      if (e.message == "grant") om_gnt[e.om][e.lane-1][e.im] <= '{valid: 1'b1, parity: 1'b1};
      if (e.message == "confirm") om_cnf[e.om][e.lane-1][e.im] <= '{valid: 1'b1, parity: 1'b1};
    end
  endtask

  task automatic check_messages(int slot, int phase_now);
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      if (e.slot != slot || e.phase != phase_now || e.lane == 0) continue;
      case (e.message)
        "request": if (phase_now == 0) expect_bit(k, im_req[e.im][e.lane-1][e.om].valid);
        "grant":   if (phase_now == 1) expect_bit(k, oa_gnt[e.om][e.lane-1][e.im].valid);
        "accept":  if (phase_now == 2) expect_bit(k, im_acc[e.im][e.lane-1][e.om].valid);
        "confirm": if (phase_now == 3) expect_bit(k, oa_cnf[e.om][e.lane-1][e.im].valid);
        default:   ;
      endcase
      if ((e.message == "request" && phase_now != 0) || (e.message == "grant" && phase_now != 1) ||
          (e.message == "accept" && phase_now != 2) || (e.message == "confirm" && phase_now != 3))
        fail({
             "message in a phase the arbiters never send it in, the trace cannot be mapped: ",
             where(e)
             });
    end
  endtask

  // Plans handed out in phase 1 of slot s are for slot s + 3.
  task automatic check_plan(int slot);
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      bit bulk_here = plan_valid[TRACE_IM] && plan[TRACE_IM].bulk_valid && int'(plan[TRACE_IM].bulk_om) == e.om;
      int due = e.slot + (e.lane == 1 ? 1 : 0);
      case (e.message)
        "fill":
        if (e.slot + 2 == slot) begin
          bit direct = plan_valid[TRACE_IM] && plan[TRACE_IM].direct_valid[e.om];
          judge(k, int'(direct) == wanted_count(k), $sformatf(
                "%s: plan for slot %0d has direct cell %0d", where(e), slot + 3, direct));
        end
        "commit":
        if (due == slot && e.who.len() > 3) begin
          int cells = bulk_here ? int'(plan[TRACE_IM].bulk_count[0]) : 0;
          judge(k, cells == wanted_count(k), $sformatf(
                "%s: plan for slot %0d carries %0d cells", where(e), slot + 3, cells));
        end else if (due == slot && e.om >= 0) begin
          judge(k, bulk_here == wanted_bit(1'b1, k), $sformatf(
                "%s: plan for slot %0d has bulk %0d to OM %0d", where(e), slot + 3, bulk_here, e.om
                ));
        end
        "read":
        if (e.slot == slot) begin
          int expected = (e.value == "none" ? 0 : e.number) + int'(e.flipped);
          judge(k, read_of_slot[e.om] == expected, $sformatf(
                "%s: the plan for slot %0d reads %0d cells", where(e), slot + 3, read_of_slot[e.om]
                ));
        end
        "credit":
        if (e.slot == slot) begin
          judge(k, credit_of_slot[e.om] == wanted_count(k), $sformatf(
                "%s: the plan for slot %0d leaves %0d cells to credit",
                where(
                    e
                ),
                slot + 3,
                credit_of_slot[e.om]
                ));
        end
        default: ;
      endcase
    end
  endtask

  task automatic check_probes();
    for (int k = 0; k < event_count; k++) begin
      event_t e = events[k];
      int first_read = check_probe[k][0];
      int last_read = check_probe[k][1];
      if (last_read < 0) continue;
      if (!probes[last_read].done || (first_read >= 0 && !probes[first_read].done)) begin
        fail({"register probe never ran: ", where(e)});
        continue;
      end
      case (e.message)
        "pv":
        judge(k, probes[last_read].value == wanted_count(k), $sformatf(
              "%s: PV reads %0d", where(e), probes[last_read].value));
        "reserve": begin
          int reserved = int'(e.flipped);
          for (int n = 0; n < event_count; n++)
          if (events[n].message == "reserve" && events[n].slot == e.slot && events[n].om == e.om)
            reserved += events[n].number;
          judge(k, probes[first_read].value - probes[last_read].value == reserved, $sformatf(
                "%s: PV went from %0d to %0d in phase 2",
                where(
                    e
                ),
                probes[first_read].value,
                probes[last_read].value
                ));
        end
        "commit": begin
          int counted = probes[last_read].value - probes[first_read].value;
          judge(k, counted == int'(wanted_bit(e.value != "none", k)), $sformatf(
                "%s: lane %0d commits counted %0d", where(e), e.lane, counted));
        end
        default: ;
      endcase
    end
  endtask

  // Each trace file must have its own line in the runs file, so that a new trace is never
  // left out of the replay.
  task automatic check_runs(string runs_path, string pattern);
    string listed[$];
    string line;
    int found;
    int fd = $fopen(runs_path, "r");
    if (fd == 0) begin
      fail({"cannot open ", runs_path});
      return;
    end
    while ($fgets(
        line, fd
    ) > 0) begin
      int at = -1;
      int stop;
      if (line.len() == 0 || line.getc(0) == "#") continue;
      for (int n = 0; n + 7 <= line.len() && at < 0; n++)
      if (line.substr(n, n + 6) == "+trace=") at = n + 7;
      if (at < 0) continue;
      stop = at;
      while (stop < line.len() && !(line.getc(stop) inside {" ", "\t", "\n"})) stop++;
      listed.push_back(line.substr(at, stop - 1));
    end
    $fclose(fd);

    found = trace_files(pattern);
    if (found == 0) fail({"no trace matches ", pattern});
    for (int n = 0; n < found; n++) begin
      string path = trace_file(n);
      bit replayed = 1'b0;
      foreach (listed[m]) if (listed[m] == path) replayed = 1'b1;
      checks++;
      if (!replayed) fail({path, " is not replayed by any line of ", runs_path});
    end
    $display("%0d traces match %s, %0d lines of %s replay one", found, pattern, listed.size(),
             runs_path);
  endtask

  task automatic replay();
    int cycle;
    int valid_now;
    int answer_now;
    int slot;
    int phase_now;
    rsf_queue_counts_t counts;
    rsf_queue_counts_t credits;

    // TRACE AND FLIPPED LINE
    if (!$value$plusargs("trace=%s", trace_name)) begin
      trace_name = "none";
      fail("no +trace given");
    end else begin
      read_trace(trace_name);
    end
    for (int k = 0; k < MAX_EVENTS; k++) evaluated[k] = 1'b0;
    if (!$value$plusargs("flip=%d", flip_line)) flip_line = 0;
    if (flip_line > 0) begin
      int hits = 0;
      for (int k = 0; k < event_count; k++)
      if (events[k].line == flip_line && checked_message(events[k].message)) begin
        events[k].flipped = 1'b1;
        hits++;
      end
      if (hits == 0) fail($sformatf("line %0d is not a checked line", flip_line));
    end
    plan_probes();

    rst_n = 1'b0;
    phase = 2'd0;
    setting_eager = 1'b0;
    setting_two_iter = 1'b0;
    setting_y = CFG.cms;
    for (int i = 0; i < K; i++) setting_direct[i] = '1;
    ctrl = '0;
    mask = '0;
    cn_reg_req = '0;
    for (int j = 0; j < K; j++)
      for (int l = 0; l < LANES; l++)
        for (int i = 0; i < K; i++) begin
          om_gnt[j][l][i] = '0;
          om_cnf[j][l][i] = '0;
        end
    for (int i = 0; i < K; i++) begin
      enq_counts[i] = '0;
      credit[i] = '0;
      credit_valid[i] = 1'b0;
      om_xoff[i] = '0;
      ia_reg_req[i] = '0;
      oa_reg_req[i] = '0;
    end
    apply_settings(0);
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Cycle 0 is phase 0 of slot 0, the cycle in which reset is released.
    // Inputs for the next cycle are written after each rising edge, outputs
    // are read at the falling edge. A register answer comes one cycle after
    // its request.
    valid_now = -1;
    answer_now = -1;
    for (cycle = 0; cycle < 4 * (last_slot + 6); cycle++) begin
      slot = cycle / 4;
      phase_now = cycle % 4;
      if ($test$plusargs("show"))
        for (int l = 0; l < 2; l++)
        $display(
            "%0d/%0d lane %0d req %b%b gnt %b%b im_gnt %b%b acc %b%b cnf %b%b plan %0d %p",
            slot,
            phase_now,
            l,
            im_req[0][l][0].valid,
            im_req[0][l][1].valid,
            om_gnt[0][l][0].valid,
            om_gnt[1][l][0].valid,
            im_gnt[0][l][0].valid,
            im_gnt[0][l][1].valid,
            im_acc[0][l][0].valid,
            im_acc[0][l][1].valid,
            om_cnf[0][l][0].valid,
            om_cnf[1][l][0].valid,
            plan_valid[0],
            plan[0]
        );
      if ($test$plusargs(
              "show"
          ) && (enq_counts[TRACE_IM] != '0 || (credit_valid[TRACE_IM] && credit[TRACE_IM] != '0)))
        $display(
            "%0d/%0d enq %x credit %0d %x",
            slot,
            phase_now,
            enq_counts[TRACE_IM],
            credit_valid[TRACE_IM],
            credit[TRACE_IM]
        );
      check_messages(slot, phase_now);
      if (phase_now == 1) begin
        bind_plan(slot);
        check_plan(slot);
      end
      if (answer_now >= 0) begin
        if (!ia_reg_rsp[TRACE_IM].ready) fail("register read got no ready");
        probes[answer_now].value = int'(ia_reg_rsp[TRACE_IM].rdata);
        probes[answer_now].done  = 1'b1;
      end

      @(posedge clk);
      answer_now = valid_now;
      valid_now  = -1;
      ia_reg_req[TRACE_IM] <= '0;
      for (int k = 0; k < probe_count; k++)
      if (probes[k].cycle == cycle + 1) begin
        ia_reg_req[TRACE_IM] <= '{
            valid: 1'b1,
            write: 1'b0,
            addr: {IA_UNIT, 12'(probes[k].offset)},
            wdata: '0
        };
        valid_now = k;
      end
      phase <= 2'(cycle + 1);
      drive_output_side((cycle + 1) / 4, (cycle + 1) % 4);
      if ((cycle + 1) % 4 == 0) apply_settings((cycle + 1) / 4);
      enq_counts[TRACE_IM] <= '0;
      credit_valid[TRACE_IM] <= 1'b0;
      credit[TRACE_IM] <= '0;
      if ((cycle + 1) % 4 == 3) begin
        counts  = '0;
        credits = '0;
        for (int k = 0; k < event_count; k++)
        if (events[k].message == "arrive" && events[k].slot == (cycle + 1) / 4)
          counts.count[2*events[k].om] = counts.count[2*events[k].om] + 4'd1;
        for (int q = 0; q < IM_QUEUES; q++) credits.count[q] = 4'(credit_due[q]);
        enq_counts[TRACE_IM] <= counts;
        credit_valid[TRACE_IM] <= 1'b1;
        credit[TRACE_IM] <= credits;
      end
      @(negedge clk);
    end
    if ($test$plusargs("show"))
      for (int k = 0; k < probe_count; k++)
        $display(
            "probe %0d: cycle %0d (%0d/%0d) offset %03x value %0d",
            k,
            probes[k].cycle,
            probes[k].cycle / 4,
            probes[k].cycle % 4,
            probes[k].offset,
            probes[k].value
        );
    check_probes();

    // Lines sent by the arbiter under test that no check reached
    for (int k = 0; k < event_count; k++)
      if (checked_message(events[k].message) && !evaluated[k])
        fail($sformatf("%s was never checked", where(events[k])));
    if (checks == 0) fail("no line of the trace was checked");
    if (flip_line > 0 && flip_failures == 0)
      fail($sformatf("line %0d still passes with its value changed", flip_line));

    if (errors > 0)
      $display("TEST FAILED: %s, %0d of %0d checks failed", trace_name, errors, checks);
    else if (flip_line > 0)
      $display(
          "TEST PASSED %s, line %0d fails with its value changed, %0d checks",
          trace_name,
          flip_line,
          checks
      );
    else $display("TEST PASSED %s, %0d checks", trace_name, checks);
  endtask

  // ---------------------------------------------------------------- RUN
  initial begin
    string runs_path;
    string pattern;
    errors = 0;
    checks = 0;
    flip_failures = 0;

    // TRACE LIST
    if ($value$plusargs("runs=%s", runs_path)) begin
      trace_name = runs_path;
      if (!$value$plusargs("pattern=%s", pattern)) pattern = "dv/tests/cases/protocol_*.txt";
      check_runs(runs_path, pattern);
      if (errors == 0) $display("TEST PASSED every trace has a replay, %0d checks", checks);
      else $display("TEST FAILED: %0d of %0d traces have no replay", errors, checks);
    end else begin
      replay();
    end
    $finish;
  end

  initial begin
    #100000;
    $display("TEST FAILED: watchdog");
    $finish;
  end

endmodule
