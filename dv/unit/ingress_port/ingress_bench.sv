// Bench for the n ingress ports of one input module with their multicast table.
module ingress_bench
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter bit PACKET = 1'b0,
    parameter string BUILD = "full"
);

  localparam int N = CFG.ports_per_module;
  localparam int K = CFG.modules;
  localparam int P = K * N;
  localparam int CAPACITY = CFG.ib_cells;
  localparam int IM_UT = 2;
  localparam int OM_OUT = 1;  // out of service in the no-path section
  localparam int OM_DIRECT = 2;  // direct link out, CMs in service
  localparam int OM_ISOLATED = K - 1;  // direct link out, later without CMs
  localparam int RESERVE = CAPACITY / (4 * N);
  localparam int GROUPS_USED = 48;

  // ---------------------------------------------------------------- CLOCK AND PHASE
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic table_rst_n = 1'b0;
  logic [1:0] phase = '0;
  longint cycle = 0;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    phase <= phase + 1'b1;
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------- DUT
  rsf_ctrl_t ctrl;
  rsf_mask_t mask;
  rsf_mask_t mask_next;  // written by the sections, taken by mask at the next edge
  logic [BEAT_W-1:0] tdata[N];
  logic tvalid[N];
  logic tlast[N];
  logic tready[N];
  logic ready_base[N];
  logic ready_bypass[N];
  rsf_ib_occupancy_t occupancy;
  logic admit[N];
  logic lookup_valid[N];
  logic [GROUP_W-1:0] lookup_group[N];
  logic [MAX_PORTS-1:0] lookup_map[N];
  logic cell_valid[N];
  logic cell_ready[N];
  rsf_ib_cell_t out_cell[N];
  rsf_reg_req_t port_req[N];
  rsf_reg_rsp_t port_rsp[N];
  rsf_reg_req_t table_req;
  rsf_reg_rsp_t table_rsp;

  always @(posedge clk) mask <= mask_next;

  for (genvar l = 0; l < N; l++) begin : g_port
    rsf_ingress_port #(
        .CFG   (CFG),
        .PACKET(PACKET)
    ) u_port (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .port_index_i   (PORT_W'(IM_UT * N + l)),
        .phase_i        (phase),
        .ctrl_i         (ctrl),
        .mask_i         (mask),
        .mask_next_i    (mask_next),
        .s_axis_tdata_i (tdata[l]),
        .s_axis_tvalid_i(tvalid[l]),
        .s_axis_tlast_i (tlast[l]),
        .s_axis_tready_o(tready[l]),
        .ready_base_o   (ready_base[l]),
        .ready_bypass_o (ready_bypass[l]),
        .occupancy_i    (occupancy),
        .admit_o        (admit[l]),
        .lookup_valid_o (lookup_valid[l]),
        .lookup_group_o (lookup_group[l]),
        .lookup_map_i   (lookup_map[l]),
        .cell_valid_o   (cell_valid[l]),
        .cell_ready_i   (cell_ready[l]),
        .cell_o         (out_cell[l]),
        .reg_req_i      (port_req[l]),
        .reg_rsp_o      (port_rsp[l])
    );
  end

  rsf_mcast_table #(
      .CFG(CFG)
  ) u_table (
      .clk_i         (clk),
      .rst_ni        (table_rst_n),
      .lookup_valid_i(lookup_valid),
      .lookup_group_i(lookup_group),
      .lookup_map_o  (lookup_map),
      .reg_req_i     (table_req),
      .reg_rsp_o     (table_rsp)
  );

  // ---------------------------------------------------------------- RANDOM
  int unsigned rng_state;

  function automatic int unsigned rand32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned below(int unsigned limit);
    return rand32() % limit;
  endfunction

  function automatic logic [BEAT_W-1:0] rand_beat();
    logic [BEAT_W-1:0] beat;
    for (int w = 0; w < BEAT_W / 32; w++) beat[32*w+:32] = rand32();
    return beat;
  endfunction

  // ---------------------------------------------------------------- FAILURES
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------- CELL BUILDER
  typedef enum int {
    KIND_GOOD,
    KIND_VERSION,
    KIND_RESERVED,
    KIND_RESERVED_HIGH,
    KIND_CHECK,
    KIND_DEST,
    KIND_EARLY_LAST,
    KIND_MISSING_LAST
  } kind_e;

  class cell_tx;
    logic [BEAT_W-1:0] beats[$];
    bit lasts[$];
  endclass

  function automatic logic [7:0] xor_bytes(logic [BEAT_W-1:0] beat);
    logic [7:0] sum = '0;
    for (int b = 0; b <= 14; b++) sum ^= beat[8*b+:8];
    return sum;
  endfunction

  // Field positions of the header in beat 0, written out by bit
  function automatic logic [BEAT_W-1:0] header_beat(bit mcast, int tc, int dest, kind_e kind);
    logic [BEAT_W-1:0] beat = rand_beat();
    beat[3:0] = (kind == KIND_VERSION) ? 4'(1 + 1 + below(14)) : 4'd1;
    beat[4] = mcast;
    beat[7:5] = 3'(tc);
    beat[17:8] = 10'(dest);
    beat[31:18] = (kind == KIND_RESERVED) ? 14'(1 << below(14)) : '0;
    beat[119:112] = (kind == KIND_RESERVED_HIGH) ? 8'(1 << below(8)) : '0;
    beat[127:120] = xor_bytes(beat);
    if (kind == KIND_CHECK) beat[127:120] ^= 8'(1 << below(8));
    return beat;
  endfunction

  // Packet build: segment fields in the user field of a good header
  function automatic cell_tx make_packet_cell(bit mcast, int tc, int dest, int packet, int index,
                                              bit last);
    cell_tx tx = make_cell(mcast, tc, dest, KIND_GOOD);
    logic [BEAT_W-1:0] head = tx.beats[0];
    head[111:32] = '0;
    head[47:32] = 16'(packet);
    head[55:48] = 8'(index);
    head[56] = last;
    head[127:120] = xor_bytes(head);
    tx.beats[0] = head;
    return tx;
  endfunction

  function automatic cell_tx make_cell(bit mcast, int tc, int dest, kind_e kind);
    cell_tx tx = new();
    int length = BEATS;
    if (kind == KIND_EARLY_LAST) length = 1 + below(3);
    if (kind == KIND_MISSING_LAST) length = BEATS + 1 + below(5);
    for (int b = 0; b < length; b++) begin
      tx.beats.push_back(b == 0 ? header_beat(mcast, tc, dest, kind) : rand_beat());
      tx.lasts.push_back(b == length - 1);
    end
    return tx;
  endfunction

  // ---------------------------------------------------------------- REFERENCE TABLE AND RULES
  logic [MAX_PORTS-1:0] table_map[MCAST_GROUPS];
  int group_list[$];

  function automatic logic [MAX_PORTS-1:0] usable_ports();
    logic [MAX_PORTS-1:0] usable = '0;
    for (int p = 0; p < P; p++) begin
      usable[p] = mask.om[p/N] && mask.direct[IM_UT][p/N];
    end
    return usable;
  endfunction

  typedef enum int {
    OUT_DELIVER,
    OUT_HEADER,
    OUT_DEST,
    OUT_FRAMING,
    OUT_NO_PATH
  } outcome_e;

  typedef struct {
    outcome_e outcome;
    rsf_cell_meta_t meta;
    logic [BEATS-1:0][BEAT_W-1:0] beats;
    bit later;  // packet build, not the first cell of its packet
  } expect_t;

  // Packet build: the reference takes class and map once per packet, at the first cell
  logic packet_cls[N];
  bit packet_no_path[N];
  logic [MAX_PORTS-1:0] first_map_out[N];  // map of the last first cell taken
  int later_class_moved = 0;  // later cells whose own beat 0 maps to another class
  int later_map_moved = 0;  // later cells taken after their group was rewritten

  function automatic expect_t classify(int lport, logic [BEAT_W-1:0] beats[BEATS], bit framing,
                                       logic beat0_cls);
    expect_t result;
    logic [BEAT_W-1:0] head = beats[0];
    int dest = int'(head[17:8]);
    bit mcast = head[4];
    int om = dest / N;
    bit later = PACKET && (head[55:48] != '0);
    result.meta  = '0;
    result.later = later;
    for (int b = 0; b < BEATS; b++) result.beats[b] = beats[b];
    if (framing) begin
      result.outcome = OUT_FRAMING;
      return result;
    end
    if (head[3:0] != 4'd1 || head[31:18] != '0 || head[119:112] != '0 || head[127:120] != xor_bytes(
            head
        )) begin
      result.outcome = OUT_HEADER;
      return result;
    end
    if (!mcast && dest >= P) begin
      result.outcome = OUT_DEST;
      return result;
    end
    result.meta.src_port = PORT_W'(IM_UT * N + lport);
    result.meta.cls = later ? packet_cls[lport] : beat0_cls;
    if (later && beat0_cls != packet_cls[lport]) later_class_moved++;
    result.meta.mcast = mcast;
    if (mcast && later) begin
      result.meta.group = GROUP_W'(dest);
      result.outcome = packet_no_path[lport] ? OUT_NO_PATH : OUT_DELIVER;
    end else if (mcast) begin
      result.meta.group = GROUP_W'(dest);
      result.meta.port_map = table_map[dest] & usable_ports();
      result.outcome = (result.meta.port_map == '0) ? OUT_NO_PATH : OUT_DELIVER;
    end else begin
      result.meta.dest_om = MOD_W'(om);
      result.meta.dest_lport = LPORT_W'(dest % N);
      result.outcome = (!mask.om[om] || (!mask.direct[IM_UT][om] && mask.cm[CFG.cms-1:0] == '0))
          ? OUT_NO_PATH : OUT_DELIVER;
    end
    return result;
  endfunction

  // The group rewritten while packets enter may show either of its two maps
  int rewrite_group = -1;
  logic [MAX_PORTS-1:0] rewrite_maps[2];

  function automatic bit map_expected(int group, logic [MAX_PORTS-1:0] seen,
                                      logic [MAX_PORTS-1:0] want);
    if (group != rewrite_group) return seen == want;
    return seen == (rewrite_maps[0] & usable_ports()) || seen == (rewrite_maps[1] & usable_ports());
  endfunction

  // Admission rule as written in the unit section
  function automatic bit rule_ok(rsf_ib_occupancy_t occ, int lport, rsf_ctrl_t settings);
    int own = int'(occ.port_cells[lport]);
    int reserve = int'(settings.ib_reserve);
    int shared_free = CAPACITY - N * reserve - N - int'(occ.used);
    if (own < reserve) return int'(occ.min_group_free) > 2 * N;
    if (shared_free <= 0) return 1'b0;
    return (own - reserve) < (shared_free >>> settings.ib_shift)
        && int'(occ.min_group_free) > 2 * N + reserve;
  endfunction

  // ---------------------------------------------------------------- LINE CARDS
  cell_tx send_queue[N][$];
  cell_tx current[N];
  int current_beat[N];
  int gap_percent = 0;  // chance of an idle cycle before a beat
  int sent_cells[N];

  // ---------------------------------------------------------------- PORT VIEW PARSER
  logic [BEAT_W-1:0] parse_beats[N][BEATS];
  logic parse_cls[N];  // class map applied at beat 0
  int parse_count[N];
  bit parse_discard[N];
  expect_t expected[N][$];
  int expected_count[N][5];  // by outcome
  int stall_expected[N];
  int admitted_total[N];
  int delivered_total[N];

  function automatic void parse_beat(int lport, logic [BEAT_W-1:0] data, bit last);
    bit framing;
    if (parse_discard[lport]) begin
      if (last) parse_discard[lport] = 1'b0;
      return;
    end
    parse_beats[lport][parse_count[lport]] = data;
    if (parse_count[lport] == 0) parse_cls[lport] = ctrl.class_map[data[7:5]];
    if (!last && parse_count[lport] < BEATS - 1) begin
      parse_count[lport]++;
      return;
    end
    framing = (parse_count[lport] != BEATS - 1) || !last;
    if (parse_count[lport] == BEATS - 1 && !last) parse_discard[lport] = 1'b1;
    parse_count[lport] = 0;
    begin
      expect_t result = classify(lport, parse_beats[lport], framing, parse_cls[lport]);
      if (PACKET && !result.later && result.outcome inside {OUT_DELIVER, OUT_NO_PATH}) begin
        packet_cls[lport] = result.meta.cls;
        packet_no_path[lport] = result.outcome == OUT_NO_PATH;
      end
      expected_count[lport][result.outcome]++;
      if (result.outcome == OUT_DELIVER) expected[lport].push_back(result);
    end
  endfunction

  // ---------------------------------------------------------------- INPUT BUFFER MODEL
  int lag = 2;
  int take_mode = 0;  // 0 prompt, 1 at the port's phase, 2 random
  int drain_delay = 8;  // cycles a taken cell stays, 0 holds cells forever
  int port_cells[N];
  int used_cells;
  int stored_cells;
  longint depart_at[$];
  int depart_port[$];
  rsf_ib_occupancy_t occupancy_pipe[4];
  rsf_ib_occupancy_t occupancy_prev;
  longint last_admit[N];
  longint valid_since[N];
  int take_wait[N];
  int shared_limit_violations = 0;
  int group_free_override = -1;

  function automatic rsf_ib_occupancy_t model_occupancy();
    rsf_ib_occupancy_t occ = '0;
    for (int l = 0; l < N; l++) occ.port_cells[l] = (CELL_ADDR_W + 1)'(port_cells[l]);
    occ.used = (CELL_ADDR_W + 1)'(used_cells);
    occ.min_group_free = (CELL_ADDR_W + 1)'((CAPACITY - used_cells) / N);
    if (group_free_override >= 0) occ.min_group_free = (CELL_ADDR_W + 1)'(group_free_override);
    return occ;
  endfunction

  // ---------------------------------------------------------------- CYCLE PROCESS
  bit traffic_reset = 1'b0;
  int tready_low_in_cell = 0;
  int line_rate_stalls[N];
  bit count_line_rate = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int l = 0; l < N; l++) cell_ready[l] <= 1'b0;
    end else begin
      // Admission checks against the occupancy of the previous cycle
      for (int l = 0; l < N; l++) begin
        if (admit[l]) begin
          if (!rule_ok(occupancy_prev, l, ctrl))
            fail($sformatf("port %0d admitted against the rule", l));
          if (cycle - last_admit[l] < 4) fail($sformatf("port %0d admits too close", l));
          last_admit[l] = cycle;
          port_cells[l]++;
          used_cells++;
          admitted_total[l]++;
        end
      end
      if (used_cells > CAPACITY) fail("admitted cells exceed the buffer");
      begin
        automatic int shared_used = 0;
        for (int l = 0; l < N; l++) begin
          if (port_cells[l] > int'(ctrl.ib_reserve))
            shared_used += port_cells[l] - int'(ctrl.ib_reserve);
        end
        if (shared_used > CAPACITY - N * int'(ctrl.ib_reserve)) shared_limit_violations++;
      end

      // Lookups follow the table schedule
      for (int l = 0; l < N; l++) begin
        if (lookup_valid[l] && int'(phase) != (l / 2) % 4) fail("lookup outside its phase");
      end

      // Beats and the port view
      for (int l = 0; l < N; l++) begin
        if (tready[l] != (ready_base[l] || (ready_bypass[l] && cell_ready[l])))
          fail($sformatf("port %0d tready differs from its two halves", l));
        if (ready_bypass[l] && !cell_valid[l])
          fail($sformatf("port %0d ready bypass without a cell to take", l));
        if (tvalid[l] && !tready[l]) begin
          stall_expected[l]++;
          if (parse_count[l] != 0 || parse_discard[l]) begin
            tready_low_in_cell++;
            fail($sformatf("port %0d tready low inside a cell", l));
          end
          if (count_line_rate) line_rate_stalls[l]++;
        end
        if (tvalid[l] && tready[l]) begin
          parse_beat(l, tdata[l], tlast[l]);
          current_beat[l]++;
          if (current_beat[l] == current[l].beats.size()) begin
            current[l] = null;
            sent_cells[l]++;
          end
        end
      end

      // Cells taken by the input buffer
      for (int l = 0; l < N; l++) begin
        if (cell_valid[l] && cell_ready[l]) begin
          stored_cells++;
          if (stored_cells > CAPACITY) fail("stored cells exceed the buffer");
          delivered_total[l]++;
          if (expected[l].size() == 0) begin
            fail($sformatf("port %0d delivered an unexpected cell", l));
          end else begin
            automatic expect_t want = expected[l].pop_front();
            if (out_cell[l].beats != want.beats) fail($sformatf("port %0d cell data mismatch", l));
            if (out_cell[l].meta.src_port != want.meta.src_port || out_cell[l].meta.cls != want.meta.cls
                || out_cell[l].meta.mcast != want.meta.mcast)
              fail($sformatf("port %0d meta mismatch", l));
            if (!want.meta.mcast && (out_cell[l].meta.dest_om != want.meta.dest_om
                || out_cell[l].meta.dest_lport != want.meta.dest_lport))
              fail($sformatf("port %0d unicast destination mismatch", l));
            if (want.meta.mcast && !want.later && (out_cell[l].meta.group != want.meta.group
                || !map_expected(
                    want.meta.group, out_cell[l].meta.port_map, want.meta.port_map
                )))
              fail($sformatf(
                   "port %0d multicast map mismatch %h %h",
                   l,
                   out_cell[l].meta.port_map,
                   want.meta.port_map
                   ));
            if (want.meta.mcast && want.later && out_cell[l].meta.port_map != first_map_out[l])
              fail($sformatf(
                   "port %0d later cell map %h, its first cell had %h",
                   l,
                   out_cell[l].meta.port_map,
                   first_map_out[l]
                   ));
            if (want.meta.mcast && want.later && int'(want.meta.group) == rewrite_group
                && first_map_out[l] != (table_map[rewrite_group] & usable_ports()))
              later_map_moved++;
            if (want.meta.mcast && !want.later) first_map_out[l] = out_cell[l].meta.port_map;
          end
          if (drain_delay > 0) begin
            depart_at.push_back(cycle + drain_delay + below(drain_delay));
            depart_port.push_back(l);
          end
        end
      end

      // Departures
      for (int d = depart_at.size() - 1; d >= 0; d--) begin
        if (depart_at[d] <= cycle) begin
          port_cells[depart_port[d]]--;
          used_cells--;
          stored_cells--;
          depart_at.delete(d);
          depart_port.delete(d);
        end
      end

      // Occupancy with lag
      occupancy_prev = occupancy;
      for (int s = 3; s > 0; s--) occupancy_pipe[s] = occupancy_pipe[s-1];
      occupancy_pipe[0] = model_occupancy();
      occupancy <= occupancy_pipe[lag-1];

      // Input buffer takes
      for (int l = 0; l < N; l++) begin
        automatic bit ready = 1'b0;
        automatic bit taken_now = cell_valid[l] && cell_ready[l];
        if (!cell_valid[l] || taken_now) begin
          valid_since[l] = -1;
        end else if (valid_since[l] < 0) begin
          valid_since[l] = cycle;
          take_wait[l]   = below(4);
        end
        case (take_mode)
          0: ready = 1'b1;
          1: ready = (int'(phase) + 1) % 4 == l % 4;
          default: ready = valid_since[l] >= 0 && cycle + 1 >= valid_since[l] + take_wait[l];
        endcase
        cell_ready[l] <= ready;
      end

      // Line card drive
      for (int l = 0; l < N; l++) begin
        automatic bit hold = tvalid[l] && !tready[l];
        if (!hold) begin
          if (current[l] == null && send_queue[l].size() > 0) begin
            current[l] = send_queue[l].pop_front();
            current_beat[l] = 0;
          end
          if (current[l] != null && below(100) >= gap_percent) begin
            tvalid[l] <= 1'b1;
            tdata[l]  <= current[l].beats[current_beat[l]];
            tlast[l]  <= current[l].lasts[current_beat[l]];
          end else begin
            tvalid[l] <= 1'b0;
            tdata[l]  <= rand_beat();
            tlast[l]  <= below(2) == 0;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- REGISTER ACCESS
  task automatic port_access(int lport, bit write, int offset, output logic [31:0] data,
                             output bit error);
    @(posedge clk);
    port_req[lport] <= '{valid: 1'b1, write: write, addr: 16'(offset), wdata: rand32()};
    @(posedge clk);
    port_req[lport] <= '0;
    if (port_rsp[lport].ready) fail("port answered in the request cycle");
    @(posedge clk);
    if (!port_rsp[lport].ready) fail("port did not answer one cycle after the request");
    data  = port_rsp[lport].rdata;
    error = port_rsp[lport].error;
  endtask

  task automatic table_write(int group, logic [MAX_PORTS-1:0] map);
    for (int half = 0; half < 2; half++) begin
      @(posedge clk);
      table_req <= '{
          valid: 1'b1,
          write: 1'b1,
          addr: 16'((group << 3) | (half << 2)),
          wdata: map[32*half+:32]
      };
      @(posedge clk);
      table_req <= '0;
      @(posedge clk);
      if (!table_rsp.ready || table_rsp.error) fail("table write refused");
    end
    table_map[group] = map;
  endtask

  task automatic table_read_check(int group);
    for (int half = 0; half < 2; half++) begin
      @(posedge clk);
      table_req <= '{
          valid: 1'b1,
          write: 1'b0,
          addr: 16'((group << 3) | (half << 2)),
          wdata: '0
      };
      @(posedge clk);
      table_req <= '0;
      @(posedge clk);
      if (!table_rsp.ready) fail("table read not answered");
      else if (!table_rsp.error && table_rsp.rdata != table_map[group][32*half+:32])
        fail($sformatf("table read group %0d half %0d wrong", group, half));
    end
  endtask

  task automatic check_counters(string label);
    logic [31:0] value;
    bit error;
    int want[6];
    int totals[6] = '{default: 0};
    for (int l = 0; l < N; l++) begin
      totals[0] += admitted_total[l];
      for (int o = 1; o <= 4; o++) totals[o] += expected_count[l][o];
      totals[5] += stall_expected[l];
    end
    $display("  %s: accepted %0d header %0d dest %0d framing %0d no path %0d stall cycles %0d",
             label, totals[0], totals[1], totals[2], totals[3], totals[4], totals[5]);
    for (int l = 0; l < N; l++) begin
      want[0] = admitted_total[l];
      want[1] = expected_count[l][OUT_HEADER];
      want[2] = expected_count[l][OUT_DEST];
      want[3] = expected_count[l][OUT_FRAMING];
      want[4] = expected_count[l][OUT_NO_PATH];
      want[5] = stall_expected[l];
      for (int c = 0; c < 6; c++) begin
        port_access(l, 1'b0, 4 * c, value, error);
        if (error) fail("counter read answered error");
        if (int'(value) != want[c])
          fail($sformatf("%s port %0d counter %0d is %0d, expected %0d", label, l, c, value, want[c]
               ));
      end
      if (admitted_total[l] != expected_count[l][OUT_DELIVER])
        fail($sformatf(
             "%s port %0d admitted %0d of %0d good cells",
             label,
             l,
             admitted_total[l],
             expected_count[l][OUT_DELIVER]
             ));
      if (delivered_total[l] != admitted_total[l])
        fail($sformatf(
             "%s port %0d delivered %0d of %0d admitted",
             label,
             l,
             delivered_total[l],
             admitted_total[l]
             ));
    end
  endtask

  task automatic clear_counters();
    logic [31:0] value;
    bit error;
    for (int l = 0; l < N; l++) begin
      for (int c = 0; c < 6; c++) begin
        port_access(l, 1'b1, 4 * c, value, error);
        if (error) fail("counter clear answered error");
      end
      for (int c = 0; c < 5; c++) begin
        port_access(l, 1'b0, 4 * c, value, error);
        if (value != 0) fail($sformatf("port %0d counter %0d not cleared", l, c));
      end
      admitted_total[l]  = 0;
      delivered_total[l] = 0;
      for (int o = 0; o < 5; o++) expected_count[l][o] = 0;
      stall_expected[l] = 0;
    end
  endtask

  // ---------------------------------------------------------------- SECTIONS
  function automatic bit traffic_idle();
    for (int l = 0; l < N; l++) begin
      if (send_queue[l].size() != 0 || current[l] != null || expected[l].size() != 0) return 1'b0;
      if (cell_valid[l]) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic wait_idle(string label, int limit);
    int waited = 0;
    while (!traffic_idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (24) @(posedge clk);
    if (!traffic_idle()) fail($sformatf("%s did not drain", label));
  endtask

  task automatic at_slot_start();
    @(posedge clk);
    while (phase != 2'd3) @(posedge clk);
  endtask

  function automatic int random_dest(bit mcast, int bad_percent);
    if (mcast) return group_list[below(group_list.size())];
    if (below(100) < bad_percent) return P + below(1024 - P);
    return below(P);
  endfunction

  task automatic queue_random(int cells_per_port, int mcast_percent, int error_percent);
    for (int l = 0; l < N; l++) begin
      for (int c = 0; c < cells_per_port; c++) begin
        bit mcast = below(100) < mcast_percent;
        kind_e kind = KIND_GOOD;
        if (below(100) < error_percent) kind = kind_e'(1 + below(7));
        if (kind == KIND_DEST && mcast) kind = KIND_GOOD;
        send_queue[l].push_back(
            make_cell(
            mcast, below(8), kind == KIND_DEST ? P + below(1024 - P) : random_dest(mcast, 0), kind
            ));
      end
    end
  endtask

  task automatic set_ctrl(int reserve, int shift);
    at_slot_start();
    ctrl.class_map  <= 8'(rand32());
    ctrl.ib_reserve <= (CELL_ADDR_W + 1)'(reserve);
    ctrl.ib_shift   <= 4'(shift);
    @(posedge clk);
  endtask

  task automatic section_basic(int cells);
    $display("section basic");
    set_ctrl(RESERVE, 1);
    queue_random(cells, 30, 0);
    wait_idle("basic", 40000);
    check_counters("basic");
    clear_counters();
  endtask

  task automatic section_errors(int cells);
    $display("section errors");
    set_ctrl(RESERVE, 1);
    // Every kind at least once on every port, then a random mix
    for (int l = 0; l < N; l++) begin
      for (int kind = 0; kind <= KIND_MISSING_LAST; kind++) begin
        send_queue[l].push_back(
            make_cell(
            1'b0, below(8), kind == KIND_DEST ? P + below(1024 - P) : below(P), kind_e'(kind)));
        send_queue[l].push_back(make_cell(
                                1'b1,
                                below(
                                    8
                                ),
                                group_list[below(
                                    group_list.size()
                                )],
                                kind == KIND_DEST ? KIND_GOOD : kind_e'(kind)
                                ));
      end
    end
    // Destinations on both sides of the last port
    for (int l = 0; l < N; l++) begin
      send_queue[l].push_back(make_cell(1'b0, below(8), P, KIND_GOOD));
      send_queue[l].push_back(make_cell(1'b0, below(8), P - 1, KIND_GOOD));
      send_queue[l].push_back(make_cell(1'b0, below(8), 1023, KIND_GOOD));
    end
    queue_random(cells, 20, 50);
    wait_idle("errors", 40000);
    check_counters("errors");
    for (int l = 0; l < N; l++) begin
      for (int o = OUT_HEADER; o <= OUT_FRAMING; o++) begin
        if (expected_count[l][o] == 0) fail($sformatf("errors section missed outcome %0d", o));
      end
    end
    clear_counters();
  endtask

  task automatic section_no_path(int cells);
    $display("section no path");
    set_ctrl(RESERVE, 1);
    at_slot_start();
    // One OM out, two direct links out, and later no CM at all
    mask_next.om[OM_OUT] <= 1'b0;
    mask_next.direct[IM_UT][OM_DIRECT] <= 1'b0;
    mask_next.direct[IM_UT][OM_ISOLATED] <= 1'b0;
    queue_random(cells, 40, 0);
    for (int l = 0; l < N; l++) begin
      send_queue[l].push_back(make_cell(1'b0, 0, OM_OUT * N + below(N), KIND_GOOD));
      send_queue[l].push_back(make_cell(1'b0, 0, OM_DIRECT * N + below(N), KIND_GOOD));
      send_queue[l].push_back(make_cell(1'b1, 0, group_list[0], KIND_GOOD));
    end
    wait_idle("no path with CMs", 40000);
    at_slot_start();
    mask_next.cm <= '0;
    queue_random(cells, 40, 0);
    for (int l = 0; l < N; l++) begin
      send_queue[l].push_back(make_cell(1'b0, 0, OM_ISOLATED * N + below(N), KIND_GOOD));
      send_queue[l].push_back(make_cell(1'b0, 0, OM_DIRECT * N + below(N), KIND_GOOD));
    end
    wait_idle("no path without CMs", 40000);
    check_counters("no path");
    for (int l = 0; l < N; l++) begin
      if (expected_count[l][OUT_NO_PATH] < 4) fail("no path section made too few drops");
    end
    clear_counters();
    at_slot_start();
    mask_next <= '1;
  endtask

  // Cells stay in the buffer, so each port is admitted exactly as far as the rule allows.
  task automatic section_limits();
    int reserve = 16;
    int shift = 2;
    int want_admits;
    int own = 0;
    int used = 0;
    rsf_ib_occupancy_t occ;
    $display("section limits");
    set_ctrl(reserve, shift);
    drain_delay = 0;
    // One port alone: reservation, then the dynamic share of the pool
    while (1) begin
      occ = '0;
      occ.port_cells[3] = (CELL_ADDR_W + 1)'(own);
      occ.used = (CELL_ADDR_W + 1)'(used);
      occ.min_group_free = (CELL_ADDR_W + 1)'((CAPACITY - used) / N);
      if (!rule_ok(occ, 3, ctrl)) break;
      own++;
      used++;
    end
    want_admits = own;
    for (int c = 0; c < want_admits + 12; c++)
      send_queue[3].push_back(make_cell(1'b0, 0, below(P), KIND_GOOD));
    repeat (8 * (want_admits + 40)) @(posedge clk);
    if (admitted_total[3] != want_admits)
      fail($sformatf("port 3 admitted %0d, rule allows %0d", admitted_total[3], want_admits));
    if (!tvalid[3] || tready[3]) fail("port 3 not backpressured at its limit");
    // The other ports fill the pool and keep their reservations
    for (int l = 0; l < N; l++) begin
      if (l != 3) begin
        for (int c = 0; c < 400; c++)
        send_queue[l].push_back(make_cell(1'b0, 0, below(P), KIND_GOOD));
      end
    end
    repeat (6000) @(posedge clk);
    for (int l = 0; l < N; l++) begin
      if (port_cells[l] < reserve) fail($sformatf("port %0d held below its reservation", l));
    end
    $display("  limits: used %0d of %0d, port 3 at %0d", used_cells, CAPACITY, port_cells[3]);
    drain_delay = 8;
    for (int l = 0; l < N; l++) begin
      for (int d = 0; d < port_cells[l]; d++) begin
        depart_at.push_back(cycle + 1 + below(400));
        depart_port.push_back(l);
      end
    end
    wait_idle("limits", 200000);
    check_counters("limits");
    clear_counters();
  endtask

  // A late port still gets its reservation after the others have taken the shared pool.
  task automatic section_reservation();
    int reserve = 40;
    $display("section reservation");
    set_ctrl(reserve, 0);
    drain_delay = 0;
    for (int l = 0; l < N - 1; l++) begin
      for (int c = 0; c < 600; c++)
      send_queue[l].push_back(make_cell(1'b0, 0, below(P), KIND_GOOD));
    end
    repeat (8000) @(posedge clk);
    for (int c = 0; c < reserve; c++)
      send_queue[N-1].push_back(make_cell(1'b0, 0, below(P), KIND_GOOD));
    repeat (8 * reserve + 400) @(posedge clk);
    if (admitted_total[N-1] != reserve)
      fail($sformatf("late port admitted %0d of its reservation %0d", admitted_total[N-1], reserve
           ));
    $display("  reservation: used %0d, late port %0d", used_cells, admitted_total[N-1]);
    drain_delay = 8;
    for (int l = 0; l < N; l++) begin
      for (int d = 0; d < port_cells[l]; d++) begin
        depart_at.push_back(cycle + 1 + below(400));
        depart_port.push_back(l);
      end
    end
    wait_idle("reservation", 400000);
    check_counters("reservation");
    clear_counters();
  endtask

  // The fullest group gates both paths, the reservation path at 2n free rows and the shared
  // path at 2n plus the reservation.
  task automatic section_groups();
    int reserve = 4;
    $display("section groups");
    set_ctrl(reserve, 0);
    drain_delay = 0;
    group_free_override = 2 * N;
    for (int l = 0; l < N; l++) begin
      for (int c = 0; c < 20; c++) send_queue[l].push_back(make_cell(1'b0, 0, below(P), KIND_GOOD));
    end
    repeat (300) @(posedge clk);
    for (int l = 0; l < N; l++) begin
      if (admitted_total[l] != 0) fail($sformatf("port %0d admitted with %0d free rows", l, 2 * N));
    end
    group_free_override = 2 * N + reserve;
    repeat (300) @(posedge clk);
    for (int l = 0; l < N; l++) begin
      if (admitted_total[l] != reserve)
        fail($sformatf(
             "port %0d admitted %0d, only its reservation %0d fits", l, admitted_total[l], reserve
             ));
    end
    group_free_override = 2 * N + reserve + 1;
    repeat (600) @(posedge clk);
    for (int l = 0; l < N; l++) begin
      if (admitted_total[l] != 20) fail($sformatf("port %0d held with free rows", l));
    end
    group_free_override = -1;
    drain_delay = 8;
    for (int l = 0; l < N; l++) begin
      for (int d = 0; d < port_cells[l]; d++) begin
        depart_at.push_back(cycle + 1 + below(100));
        depart_port.push_back(l);
      end
    end
    wait_idle("groups", 40000);
    check_counters("groups");
    clear_counters();
  endtask

  task automatic section_line_rate(int cells, int mcast_percent);
    longint start;
    $display("section line rate, multicast %0d%%", mcast_percent);
    set_ctrl(2 * RESERVE, 0);
    gap_percent = 0;
    drain_delay = 4;
    queue_random(cells, mcast_percent, 0);
    // The first cell of each port may wait for the first admission
    repeat (12) @(posedge clk);
    for (int l = 0; l < N; l++) line_rate_stalls[l] = 0;
    count_line_rate = 1'b1;
    start = cycle;
    while (send_queue[0].size() > 0) @(posedge clk);
    count_line_rate = 1'b0;
    for (int l = 0; l < N; l++) begin
      if (line_rate_stalls[l] != 0)
        fail($sformatf("port %0d lost %0d cycles at line rate", l, line_rate_stalls[l]));
    end
    wait_idle("line rate", 40000);
    check_counters("line rate");
    clear_counters();
  endtask

  task automatic section_reset(int cells);
    $display("section reset");
    set_ctrl(RESERVE, 1);
    queue_random(3 * cells, 30, 20);
    repeat (100 + below(300)) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    // Everything behind the ports is reset with them, the line cards carry on mid-cell
    for (int l = 0; l < N; l++) begin
      expected[l].delete();
      parse_count[l] = 0;
      parse_discard[l] = 1'b0;
      port_cells[l] = 0;
      admitted_total[l] = 0;
      delivered_total[l] = 0;
      for (int o = 0; o < 5; o++) expected_count[l][o] = 0;
      stall_expected[l] = 0;
      last_admit[l] = -8;
      valid_since[l] = -1;
    end
    depart_at.delete();
    depart_port.delete();
    used_cells   = 0;
    stored_cells = 0;
    for (int s = 0; s < 4; s++) occupancy_pipe[s] = '0;
    occupancy = '0;
    occupancy_prev = '0;
    for (int l = 0; l < N; l++) begin
      if (tready[l]) fail("tready high in reset");
      if (cell_valid[l]) fail("cell_valid high in reset");
    end
    rst_n = 1'b1;
    // A register access in the first cycle after reset
    begin
      logic [31:0] value;
      bit error;
      port_access(0, 1'b0, 0, value, error);
      if (value != 0 || error) fail("counter not zero after reset");
    end
    wait_idle("reset", 80000);
    if (admitted_total[0] == 0 || expected_count[0][OUT_FRAMING] + expected_count[0][OUT_HEADER] == 0)
      fail("reset section left no traffic after the reset");
    check_counters("reset");
    clear_counters();
  endtask

  // Packets of one to six cells while CLASS_MAP and one group are rewritten every few cycles
  task automatic section_packets(int packets);
    int empty_group = group_list[7];
    bit done = 1'b0;
    logic [7:0] class_maps[2];
    $display("section packets");
    set_ctrl(RESERVE, 1);
    rewrite_group = MCAST_GROUPS - 1;
    while (rewrite_group inside {group_list}) rewrite_group--;
    rewrite_maps[0] = {rand32(), rand32() | 32'(1 << below(P))};
    rewrite_maps[1] = {rewrite_maps[0][63:32], 32'(~rewrite_maps[0][31:0]) | 32'(1 << below(P))};
    table_write(rewrite_group, rewrite_maps[0]);
    class_maps[0] = 8'(rand32());
    class_maps[1] = ~class_maps[0];
    for (int l = 0; l < N; l++) begin
      for (int packet = 0; packet < packets; packet++) begin
        automatic int cells = 1 + below(6);
        automatic bit mcast = below(2) == 0;
        automatic int tc = below(8);
        automatic int dest = below(P);
        if (mcast) begin
          automatic int pick = below(10);
          dest = (pick < 8) ? rewrite_group : (pick == 8) ? empty_group : random_dest(1'b1, 0);
        end
        for (int c = 0; c < cells; c++) begin
          send_queue[l].push_back(make_packet_cell(mcast, tc, dest, packet, c, c == cells - 1));
        end
      end
    end
    // The halves of the group are written one at a time, and only the low half changes
    fork
      begin
        automatic int turn = 0;
        while (!done) begin
          repeat (8 + below(32)) @(posedge clk);
          ctrl.class_map <= class_maps[turn%2];
          repeat (8 + below(32)) @(posedge clk);
          table_write(rewrite_group, rewrite_maps[turn%2]);
          turn++;
        end
      end
      begin
        for (int l = 0; l < N; l++) begin
          while (send_queue[l].size() > 0 || current[l] != null) @(posedge clk);
        end
        done = 1'b1;
      end
    join
    wait_idle("packets", 40000);
    check_counters("packets");
    $display("  packets: later cells with a moved class %0d, with a rewritten map %0d",
             later_class_moved, later_map_moved);
    if (later_class_moved == 0) fail("packets section never moved the class inside a packet");
    if (later_map_moved == 0) fail("packets section never rewrote a group inside a packet");
    clear_counters();
    rewrite_group = -1;
  endtask

  // ---------------------------------------------------------------- MAIN
  initial begin
    automatic int seed = 1;
    automatic string sections = "all";
    automatic int cells = 60;
    automatic string build = "full";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sections=%s", sections));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("lag=%d", lag));
    void'($value$plusargs("take=%d", take_mode));
    void'($value$plusargs("gap=%d", gap_percent));
    rng_state = 32'h9e37_79b9 ^ seed;
    void'($value$plusargs("build=%s", build));
    if (build != BUILD) begin
      wait (0);
    end
    $display("%s build, seed %0d sections %s lag %0d take %0d", BUILD, seed, sections, lag,
             take_mode);

    ctrl = '0;
    ctrl.ib_reserve = 64;
    ctrl.ib_shift = 1;
    mask = '1;
    mask_next = '1;
    table_req = '0;
    occupancy = '0;
    occupancy_prev = '0;
    for (int s = 0; s < 4; s++) occupancy_pipe[s] = '0;
    used_cells   = 0;
    stored_cells = 0;
    for (int l = 0; l < N; l++) begin
      tvalid[l] = 1'b0;
      tdata[l] = '0;
      tlast[l] = 1'b0;
      cell_ready[l] = 1'b0;
      port_req[l] = '0;
      current[l] = null;
      port_cells[l] = 0;
      last_admit[l] = -8;
      valid_since[l] = -1;
      parse_count[l] = 0;
      parse_discard[l] = 1'b0;
    end

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    table_rst_n = 1'b1;

    // Table after its clearing sweep, then random maps
    repeat (1100) @(posedge clk);
    for (int g = 0; g < GROUPS_USED; g++) begin
      automatic int group = (g == 0) ? 0 : below(MCAST_GROUPS);
      automatic logic [MAX_PORTS-1:0] map = {rand32(), rand32()};
      if (g % 8 == 7) map = '0;  // an empty group is a no-path drop
      if (g % 8 == 3) map = MAX_PORTS'((1 << N) - 1) << (N * below(K));  // one OM only
      table_write(group, map);
      group_list.push_back(group);
    end
    table_read_check(group_list[1]);

    begin
      logic [31:0] value;
      bit error;
      port_access(0, 1'b0, 'h18, value, error);
      if (!error) fail("unmapped register did not answer error");
      port_access(0, 1'b0, 'h40, value, error);
      if (!error) fail("unmapped register did not answer error");
    end

    if (PACKET) begin
      section_packets(cells);
      sections = "none";
    end
    if (sections == "all" || sections == "basic") section_basic(cells);
    if (sections == "all" || sections == "errors") section_errors(cells);
    if (sections == "all" || sections == "nopath") section_no_path(cells);
    if (sections == "all" || sections == "limits") section_limits();
    if (sections == "all" || sections == "reservation") section_reservation();
    if (sections == "all" || sections == "groups") section_groups();
    if (sections == "all" || sections == "linerate") begin
      section_line_rate(cells, 0);
      take_mode = 1;
      section_line_rate(cells, 0);
      take_mode = 0;
      section_line_rate(cells, 100);
    end
    if (sections == "all" || sections == "reset") section_reset(cells);

    if (shared_limit_violations != 0) fail("shared cells reached into the reservations");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
