// Testbench state is updated in order inside each clocked process.
// verilator lint_off BLKSEQ
module tb_rsf_fabric;
  import rsf_pkg::*;
  import rsf_tb_common_pkg::*;
  import rsf_tb_pkg::*;

`include "rsf_tb_harness.svh"

  localparam int K = CFG.modules;
  localparam int N = CFG.ports_per_module;
  localparam int C = CFG.cms;
  localparam int P = K * N;
  localparam int LINKS = 2 * K * K + 2 * C * K;
  localparam int RX_FIRST = K * K;  // direct_rx links start here
  localparam int CM_IN_FIRST = 2 * K * K;
  localparam int CM_OUT_FIRST = 2 * K * K + C * K;
  localparam logic [1:0] SYNC_KIND = 2'b11;  // sync marker beat, direct links only

  // ---------------------------------------------------------------- DUT
  logic [P-1:0][BEAT_W-1:0] s_tdata;
  logic [P-1:0] s_tvalid;
  logic [P-1:0] s_tlast;
  logic [P-1:0] s_tready;
  logic [P-1:0][BEAT_W-1:0] m_tdata;
  logic [P-1:0] m_tvalid;
  logic [P-1:0] m_tlast;
  logic [P-1:0][7:0] m_tuser;
  logic [P-1:0] m_tready;
  logic irq;

  rsf_fabric #(
      .CFG(CFG)
  ) dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .s_axis_tdata_i (s_tdata),
      .s_axis_tvalid_i(s_tvalid),
      .s_axis_tlast_i (s_tlast),
      .s_axis_tready_o(s_tready),
      .m_axis_tdata_o (m_tdata),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tready_i(m_tready),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (4'hf),
      .pprot_i        (3'b000),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq)
  );

  // ---------------------------------------------------------------- TESTBENCH STATE
  longint cycle;
  bit traffic_on = 1'b0;
  bit sources_on = 1'b1;
  bit in_reset = 1'b0;  // rst_ni low or its release not yet through
  bit started = 1'b0;  // first reset released
  bit reset_taken = 1'b0;  // a rising edge has seen rst_ni low
  int ready_mode = 0;  // 0 always ready, 1 random, 2 stalled ports
  int ready_percent = 100;
  logic [P-1:0] stalled_ports = '0;
  int monitor_errors = 0;
  bit irq_enabled = 1'b0;  // a test enabled interrupt causes

  // Settings as last written by the tests, and the slot of the last change
  bit ctrl_eager = 1'b0;
  bit ctrl_two_iter = 1'b0;
  bit two_iter_used = 1'b0;
  int cm_mask_set = (1 << C) - 1;
  logic [K-1:0] direct_down[K];  // [IM] OM bits taken out of service
  longint settings_slot = 0;

  function automatic longint slot_now();
    return cycle >> 2;
  endfunction

  task automatic monitor_error(string what);
    monitor_errors++;
    if (monitor_errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // ---------------------------------------------------------------- INGRESS DRIVERS
  int src_beat[P];
  int src_last[P];
  bit src_busy[P];
  int stall_seen[P];  // cycles with tvalid high and tready low

  // Next values are built in full and assigned once, because Verilator keeps
  // only the last of several nonblocking writes to bits of one packed vector.
  logic [P-1:0][BEAT_W-1:0] next_tdata;
  logic [P-1:0] next_tvalid;
  logic [P-1:0] next_tlast;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (traffic_on && cycle[1:0] == 2'd0) tb_generate(int'(slot_now()));
    if (started && cycle[1:0] == 2'd0) arb_traffic_slot();

    next_tdata = s_tdata;
    for (int p = 0; p < P; p++) begin
      bit [BEAT_W-1:0] data;
      bit last;

      if (in_reset && s_tready[p]) monitor_error($sformatf("port %0d tready high in reset", p));
      if (!in_reset && started && s_tvalid[p] && !s_tready[p]) stall_seen[p]++;

      if (s_tvalid[p] && s_tready[p]) begin
        if (src_beat[p] == src_last[p]) begin
          tb_source_done(p, cycle);
          src_busy[p] = 1'b0;
        end else begin
          src_beat[p]++;
        end
      end

      if (!src_busy[p] && sources_on && tb_source_beats(p) > 0) begin
        src_busy[p] = 1'b1;
        src_beat[p] = 0;
        src_last[p] = tb_source_beats(p) - 1;
      end

      next_tvalid[p] = src_busy[p];
      next_tlast[p]  = 1'b0;
      if (src_busy[p]) begin
        void'(tb_source_beat(p, src_beat[p], data, last));
        next_tdata[p] = data;
        next_tlast[p] = last;
      end
    end
    s_tdata  <= next_tdata;
    s_tvalid <= next_tvalid;
    s_tlast  <= next_tlast;
  end

  task automatic drop_sources();
    for (int p = 0; p < P; p++) src_busy[p] = 1'b0;
  endtask

  // ---------------------------------------------------------------- EGRESS MONITORS
  int snk_beat[P];
  longint snk_first[P];
  logic [7:0] snk_user[P];
  logic [3:0][BEAT_W-1:0] snk_data[P];
  logic [P-1:0] held_valid;
  logic [P-1:0][BEAT_W-1:0] held_data;
  logic [P-1:0][7:0] held_user;
  logic [P-1:0] held_last;

  logic [P-1:0] next_tready;
  longint class_window_start = 0;
  longint class_window_end = 0;
  int class_out[P][2];  // cells that started to leave in the class window

  // The module resets gated by the fault manager are low from time 0 without a
  // falling edge, so their flops hold random values until the first rising edge
  // that sees the reset. The monitor starts at the edge after that one.
  always @(posedge clk) begin
    for (int p = 0; p < P; p++) begin
      case (ready_mode)
        1: next_tready[p] = $urandom_range(99) < ready_percent;
        2: next_tready[p] = !stalled_ports[p];
        default: next_tready[p] = 1'b1;
      endcase
      if (!reset_taken) continue;

      if (in_reset && m_tvalid[p]) monitor_error($sformatf("port %0d m_tvalid high in reset", p));
      if (p == 0 && !in_reset && !irq_enabled && irq) monitor_error("irq_o high with every cause disabled");

      if (!in_reset && held_valid[p] && (!m_tvalid[p] || m_tdata[p] != held_data[p] ||
          m_tuser[p] != held_user[p] || m_tlast[p] != held_last[p]))
        monitor_error($sformatf("port %0d changed a beat before tready", p));

      if (m_tvalid[p] && m_tready[p]) begin
        if (snk_beat[p] == 0) begin
          snk_first[p] = cycle;
          snk_user[p]  = m_tuser[p];
          if (slot_now() >= class_window_start && slot_now() < class_window_end)
            class_out[p][m_tuser[p][6]]++;
        end else if (m_tuser[p] != snk_user[p]) begin
          monitor_error($sformatf("port %0d tuser changed inside a cell", p));
        end
        snk_data[p][snk_beat[p]] = m_tdata[p];
        if (m_tlast[p] != (snk_beat[p] == 3))
          monitor_error($sformatf("port %0d tlast %0d on beat %0d", p, m_tlast[p], snk_beat[p]));
        if (snk_beat[p] == 3) begin
          cover_copy(snk_data[p][0]);
          tb_sink_cell(p, snk_data[p], int'(snk_user[p]), snk_first[p]);
          snk_beat[p] = 0;
        end else begin
          snk_beat[p]++;
        end
      end
    end
    held_valid <= m_tvalid & ~m_tready;
    held_data  <= m_tdata;
    held_user  <= m_tuser;
    held_last  <= m_tlast;
    m_tready   <= next_tready;
    if (!rst_n) reset_taken = 1'b1;
  end

  // ---------------------------------------------------------------- LINK MONITORS
  rsf_link_beat_t link_beat[LINKS];

  for (genvar i = 0; i < K; i++) begin : g_direct
    for (genvar j = 0; j < K; j++) begin : g_om
      assign link_beat[i*K+j] = dut.u_core.direct_tx[i][j];
      assign link_beat[RX_FIRST+j*K+i] = dut.u_core.direct_rx[j][i];
    end
  end
  for (genvar c = 0; c < C; c++) begin : g_cm
    for (genvar i = 0; i < K; i++) begin : g_port
      assign link_beat[CM_IN_FIRST+c*K+i] = dut.u_core.cm_in[c][i];
      assign link_beat[CM_OUT_FIRST+c*K+i] = dut.u_core.cm_out[c][i];
    end
  end

  int link_phase;  // cycle modulo 4 of beat 0 on a transmit link
  int link_pos[LINKS];
  bit link_sync[LINKS];  // the beats in progress are a sync marker
  logic [BEAT_W-1:0] link_data[LINKS][4];
  logic [SIDE_W-1:0] link_tag[LINKS];
  int link_cells[LINKS];
  int cm_pair_cells[K][K];  // IM, OM of cells seen entering the CMs
  int port_departed[P];  // cells of each source port sent by its IM

  // Cells of the slot being sent, per IM and OM, for the per-slot checks
  int slot_direct_cls[K][K];  // -1 none
  int slot_cm[K][K][2];  // [IM][OM][class]
  int slot_cm_any[K];
  longint link_slot;  // slot of the cells last completed on the transmit links
  logic [C-1:0] cm_mask_history[8];

  // Bulk statistics since the last clear_link_counts
  int bulks_seen;
  int bulks_short;  // threshold mode, settings stable, fewer than y CM cells
  int bulks_with_direct;
  int slots_checked;

  // Record of the transmit links for the comparison with the arbitration model
  localparam int LOG_SLOTS = 4096;
  bit log_on = 1'b0;
  int log_slots;
  int log_direct_cls[LOG_SLOTS][K][K];
  int log_cm[LOG_SLOTS][K][K][2];

  function automatic string link_name(int l);
    if (l < RX_FIRST) return $sformatf("direct_tx[%0d][%0d]", l / K, l % K);
    if (l < CM_IN_FIRST) return $sformatf("direct_rx[%0d][%0d]", (l - RX_FIRST) / K, (l - RX_FIRST) % K);
    if (l < CM_OUT_FIRST)
      return $sformatf("cm_in[%0d][%0d]", (l - CM_IN_FIRST) / K, (l - CM_IN_FIRST) % K);
    return $sformatf("cm_out[%0d][%0d]", (l - CM_OUT_FIRST) / K, (l - CM_OUT_FIRST) % K);
  endfunction

  always @(posedge clk) begin
    if (in_reset || !started) begin
      for (int l = 0; l < LINKS; l++) link_pos[l] = 0;
    end else begin
      for (int l = 0; l < LINKS; l++) begin
        rsf_link_beat_t b;
        int offset;
        b = link_beat[l];
        offset = (l >= RX_FIRST && l < CM_IN_FIRST) || l >= CM_OUT_FIRST ? CM_LATENCY : 0;

        if (b.kind == LINK_IDLE) begin
          if (b.data != IDLE_DATA || b.side != IDLE_SIDE)
            monitor_error({link_name(l), " idle beat is not exact"});
          if (link_pos[l] != 0) monitor_error({link_name(l), " idle inside a cell"});
          link_pos[l] = 0;
        end else if (b.kind == LINK_CELL || (b.kind == SYNC_KIND && l < CM_IN_FIRST)) begin
          if (link_pos[l] == 0) begin
            if (link_phase < 0 && offset == 0) link_phase = int'(cycle[1:0]);
            if (link_phase >= 0 && int'(cycle[1:0]) != (link_phase + offset) % 4)
              monitor_error({link_name(l), " cell starts off its slot"});
            link_tag[l]  = b.side;
            link_sync[l] = b.kind == SYNC_KIND;
          end else if (link_sync[l] != (b.kind == SYNC_KIND)) begin
            monitor_error({link_name(l), " changed its beat kind inside a cell"});
          end else if (link_pos[l] < 3 && b.side != '0) begin
            monitor_error({link_name(l), " side of beat 1 or 2 is not zero"});
          end
          if (link_sync[l] && b.data != IDLE_DATA) monitor_error({link_name(l), " sync marker data is not idle"});
          link_data[l][link_pos[l]] = b.data;
          if (link_pos[l] == 3 && link_sync[l]) begin
            logic [31:0] crc;
            rsf_tag_t tag;
            crc = tb_link_crc(link_tag[l], {link_data[l][3], link_data[l][2], link_data[l][1],
                                            link_data[l][0]});
            tag = rsf_tag_t'(link_tag[l]);
            if (b.side[31:0] != crc)
              monitor_error($sformatf("%s sync marker CRC %08x, expected %08x", link_name(l), b.side[31:0], crc));
            if (tag.mcast || tag.group != '0 || int'(tag.dest_om) != (l < RX_FIRST ? l % K : (l - RX_FIRST) / K))
              monitor_error({link_name(l), " sync marker tag does not name the link's OM as unicast"});
            link_pos[l] = 0;
          end else if (link_pos[l] == 3) begin
            logic [31:0] crc;
            // verilator lint_off UNUSEDSIGNAL
            rsf_tag_t tag;
            // verilator lint_on UNUSEDSIGNAL
            crc = tb_link_crc(link_tag[l], {link_data[l][3], link_data[l][2], link_data[l][1],
                                            link_data[l][0]});
            if (b.side[31:0] != crc)
              monitor_error($sformatf("%s CRC %08x, expected %08x", link_name(l), b.side[31:0], crc));
            tag = rsf_tag_t'(link_tag[l]);
            if (l >= CM_IN_FIRST && l < CM_OUT_FIRST)
              cm_pair_cells[(l-CM_IN_FIRST)%K][tag.dest_om]++;
            if ((l >= RX_FIRST && l < CM_IN_FIRST) || l >= CM_OUT_FIRST) class_probe_arrival(l, tag);
            if (l < RX_FIRST) begin
              if (!tag.mcast && int'(tag.dest_om) != l % K)
                monitor_error($sformatf("%s carried a cell for OM %0d", link_name(l), tag.dest_om));
              if (slot_direct_cls[l/K][l%K] >= 0)
                monitor_error({link_name(l), " carried two cells in one slot"});
              slot_direct_cls[l/K][l%K] = int'(tag.cls);
              port_departed[tag.src_port]++;
            end else if (l >= CM_IN_FIRST && l < CM_OUT_FIRST) begin
              if (int'(tag.src_port) / N != (l - CM_IN_FIRST) % K)
                monitor_error($sformatf("%s carried a cell of port %0d", link_name(l), tag.src_port));
              slot_cm[(l-CM_IN_FIRST)%K][tag.dest_om][tag.cls]++;
              slot_cm_any[(l-CM_IN_FIRST)%K]++;
              port_departed[tag.src_port]++;
            end
            link_cells[l]++;
            link_pos[l] = 0;
          end else begin
            link_pos[l]++;
          end
        end else begin
          monitor_error($sformatf("%s beat of kind %0d", link_name(l), b.kind));
        end
      end
      if (link_phase >= 0 && int'(cycle[1:0]) == (link_phase + 3) % 4) begin
        link_slot = (cycle - 3) >> 2;
        check_slot_pairs();
      end
    end
  end

  // Cells of one slot on the transmit links: one bulk per IM and per OM, at
  // most y CM cells, and in threshold mode y cells unless the read plan cut
  // the run. Settings are taken as stable eight slots after a change.
  task automatic check_slot_pairs();
    logic [C-1:0] recent = '0;
    int y;
    bit stable;
    for (int h = 7; h > 0; h--) cm_mask_history[h] = cm_mask_history[h-1];
    cm_mask_history[0] = C'(cm_mask_set);
    for (int h = 0; h < 8; h++) recent |= cm_mask_history[h];
    y = $countones(C'(cm_mask_set));
    stable = slot_now() > settings_slot + 8 && recent == C'(cm_mask_set);
    slots_checked++;

    for (int i = 0; i < K; i++) begin
      int oms = 0;
      for (int j = 0; j < K; j++) begin
        int cells = slot_cm[i][j][0] + slot_cm[i][j][1];
        if (cells == 0) continue;
        oms++;
        bulks_seen++;
        if (slot_direct_cls[i][j] >= 0) bulks_with_direct++;
        if (stable && !ctrl_eager && !direct_down[i][j] && cells < y) bulks_short++;
      end
      if (oms > 1) monitor_error($sformatf("IM %0d sent CM cells to %0d OMs in slot %0d", i, oms, link_slot));
      if (slot_cm_any[i] > $countones(recent))
        monitor_error($sformatf("IM %0d sent %0d CM cells in slot %0d with at most %0d CMs in service", i,
                                slot_cm_any[i], link_slot, $countones(recent)));
    end
    for (int j = 0; j < K; j++) begin
      int ims = 0;
      for (int i = 0; i < K; i++) if (slot_cm[i][j][0] + slot_cm[i][j][1] > 0) ims++;
      if (ims > 1) monitor_error($sformatf("OM %0d took CM cells from %0d IMs in slot %0d", j, ims, link_slot));
    end

    class_probe_slot();
    cover_slot();
    if (log_on) begin
      if (log_slots < LOG_SLOTS) begin
        for (int i = 0; i < K; i++)
          for (int j = 0; j < K; j++) begin
            log_direct_cls[log_slots][i][j] = slot_direct_cls[i][j];
            log_cm[log_slots][i][j] = slot_cm[i][j];
          end
        log_slots++;
      end
    end

    for (int i = 0; i < K; i++) begin
      slot_cm_any[i] = 0;
      for (int j = 0; j < K; j++) begin
        slot_direct_cls[i][j] = -1;
        slot_cm[i][j] = '{0, 0};
      end
    end
  endtask

  function automatic int direct_tx_cells(int im, int om);
    return link_cells[im*K+om];
  endfunction

  function automatic int cm_in_cells(int cm);
    int total = 0;
    for (int i = 0; i < K; i++) total += link_cells[CM_IN_FIRST+cm*K+i];
    return total;
  endfunction

  // Every cell sent on a link arrives, and every CM output carries what its inputs took.
  task automatic check_link_counts(test_result result);
    for (int i = 0; i < K; i++)
      for (int j = 0; j < K; j++)
        result.check(link_cells[i*K+j] == link_cells[RX_FIRST+j*K+i],
                     $sformatf("direct link %0d to %0d sent %0d cells and delivered %0d", i, j,
                               link_cells[i*K+j], link_cells[RX_FIRST+j*K+i]));
    for (int c = 0; c < C; c++) begin
      int out_cells = 0;
      for (int j = 0; j < K; j++) out_cells += link_cells[CM_OUT_FIRST+c*K+j];
      result.check(cm_in_cells(c) == out_cells, $sformatf(
                   "CM %0d took %0d cells and sent %0d", c, cm_in_cells(c), out_cells));
    end
  endtask

  task automatic clear_link_counts();
    for (int l = 0; l < LINKS; l++) link_cells[l] = 0;
    for (int i = 0; i < K; i++) for (int j = 0; j < K; j++) cm_pair_cells[i][j] = 0;
    for (int p = 0; p < P; p++) port_departed[p] = 0;
    bulks_seen = 0;
    bulks_short = 0;
    bulks_with_direct = 0;
    slots_checked = 0;
  endtask

  // ---------------------------------------------------------------- RESET
  // rst_ni falls between edges, as an asynchronous reset may, and rises at a falling edge.
  // Reset is low from time 0, and the first rising edge only loads the flops,
  // so the checks in reset start at the second edge.
  task automatic assert_reset();
    #0.3 rst_n = 1'b0;
    in_reset = 1'b1;
    // The slot timer restarts with the reset, so the link phase is learned again.
    link_phase = -1;
    psel = 1'b0;
    penable = 1'b0;
    for (int p = 0; p < P; p++) snk_beat[p] = 0;
    for (int i = 0; i < K; i++) begin
      slot_cm_any[i] = 0;
      for (int j = 0; j < K; j++) begin
        slot_direct_cls[i][j] = -1;
        slot_cm[i][j] = '{0, 0};
      end
    end
  endtask

  // The third rising edge after rst_ni rises is the first that may accept.
  task automatic release_reset();
    @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    started  = 1'b1;
  endtask

  // ---------------------------------------------------------------- TEST HELPERS
  task automatic wait_slots(int slots);
    repeat (4 * slots) @(posedge clk);
  endtask

  function automatic bit pattern_from_name(string name, output pattern_e pattern);
    pattern = PATTERN_UNIFORM;
    case (name)
      "uniform": pattern = PATTERN_UNIFORM;
      "trans_diagonal": pattern = PATTERN_TRANS_DIAGONAL;
      "bi_diagonal": pattern = PATTERN_BI_DIAGONAL;
      "spread": pattern = PATTERN_SPREAD;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  task automatic start_traffic(pattern_e pattern, bit bursty, real load);
    tb_set_traffic(int'(pattern), int'(bursty), load, 1);
    cover_pattern = int'(pattern);
    traffic_on = 1'b1;
  endtask

  // Stop new arrivals and wait until every accepted cell has left or nothing moves for a while.
  task automatic drain(int quiet_limit = 400);
    int quiet = 0;
    int last_delivered = -1;
    traffic_on = 1'b0;
    while (quiet < quiet_limit) begin
      int backlog = 0;
      wait_slots(1);
      for (int p = 0; p < P; p++) backlog += tb_line_backlog(p);
      if (backlog == 0 && tb_count(COUNT_DELIVERED) == tb_count(COUNT_ACCEPTED)) break;
      if (tb_count(COUNT_DELIVERED) == last_delivered) quiet++;
      else quiet = 0;
      last_delivered = tb_count(COUNT_DELIVERED);
    end
    wait_slots(8);
  endtask

  task automatic set_ctrl(bit eager, bit two_iter);
    apb_write(24'(tb_reg(REG_CTRL, 0)), {30'b0, two_iter, eager});
    ctrl_eager = eager;
    ctrl_two_iter = two_iter;
    if (two_iter) two_iter_used = 1'b1;
    settings_slot = slot_now();
  endtask

  task automatic set_cm_mask(int mask);
    apb_write(24'(tb_reg(REG_CM_MASK, 0)), 32'(mask));
    cm_mask_set = mask & ((1 << C) - 1);
    settings_slot = slot_now();
  endtask

  // Request mode and iteration count from +mode=threshold|eager and +iters=1|2
  function automatic void mode_from_args(output bit eager, output bit two_iter);
    string mode;
    int iters;
    eager = 1'b0;
    two_iter = 1'b0;
    if ($value$plusargs("mode=%s", mode)) eager = mode == "eager";
    if ($value$plusargs("iters=%d", iters)) two_iter = iters == 2;
  endfunction

  function automatic string mode_fields();
    string mode = "threshold";
    if (ctrl_eager) mode = "eager";
    return $sformatf("mode=%s iters=%0d", mode, ctrl_two_iter ? 2 : 1);
  endfunction

  // One parseable line per measured figure set
  function automatic void result_line(test_result result, string fields);
    $display("RESULT name=%s %s %s", result.name, mode_fields(), fields);
  endfunction

  task automatic set_mode_from_args();
    bit eager;
    bit two_iter;
    mode_from_args(eager, two_iter);
    set_ctrl(eager, two_iter);
  endtask

  // ---------------------------------------------------------------- RECOVERY AFTER A CM LEAVES
  localparam int RECOVERY_SLOTS = 64;
  // Zero-load latency limit, one slot to take the cell in and the limit on the
  // mean delay over the shadow switch
  localparam int RECOVERY_LATENCY = 16 + 1 + 3;

  function automatic int recovery_windows(int slots);
    return slots / RECOVERY_SLOTS;
  endfunction

  function automatic int recovery_start(int left_slot);
    return left_slot + RECOVERY_SLOTS;
  endfunction

  // Testbench slot in which the fabric's slot numbered fabric_slot starts
  function automatic int testbench_slot(int fabric_slot);
    return int'((cycle - longint'(link_phase)) >>> 2) - slot_after(dut_slot(cycle), fabric_slot);
  endfunction

  task automatic wait_until_slot(int slot);
    while (slot_now() < longint'(slot)) @(posedge clk);
  endtask

  // Every line card held for +late_recovery=D slots from the first window, so
  // that a fabric recovering D slots late can be shown to fail the check.
  task automatic hold_late_recovery();
    int slots;
    if (!$value$plusargs("late_recovery=%d", slots) || slots <= 0) return;
    $display("line cards held for %0d slots from slot %0d", slots, slot_now());
    sources_on = 1'b0;
    wait_slots(slots);
    sources_on = 1'b1;
  endtask

  function automatic real recovery_ratio(int window, int latency);
    int ideal = tb_recovery_delivered(window, 0, 1);
    return ideal > 0 ? real'(tb_recovery_delivered(window, latency, 0)) / real'(ideal) : 0.0;
  endfunction

  // Windows of 64 slots from 64 slots after the CM left service. Only the
  // cells offered in a window count for it, so a backlog drained inside it
  // cannot make up for a stall. An ideal output-queued switch fed the same
  // cells is the reference: what it delivers of them inside the window is
  // the offered load less the output queueing of the traffic itself, which at
  // load 0.9 swings by several percent from one window to the next. The fabric
  // must deliver at least 98% of that within RECOVERY_LATENCY slots of the
  // window's end. In steady state the layout build's lowest window is about
  // 1.01, and line cards held 12 slots from the first window fail.
  task automatic check_recovery(test_result result, string figure, int left_slot, int windows);
    int offered = 0;
    int ideal = 0;
    int delivered = 0;
    int lowest_window = 0;
    int needed = -1;
    real lowest = 0.0;
    for (int k = 0; k < windows; k++) begin
      offered += tb_recovery_offered(k);
      ideal += tb_recovery_delivered(k, 0, 1);
      delivered += tb_recovery_delivered(k, RECOVERY_LATENCY, 0);
      if (k == 0 || recovery_ratio(k, RECOVERY_LATENCY) < lowest) begin
        lowest = recovery_ratio(k, RECOVERY_LATENCY);
        lowest_window = k;
      end
    end

    // smallest latency that would pass, as a margin
    for (int latency = 0; latency < 500 && needed < 0; latency++) begin
      bit pass = 1'b1;
      for (int k = 0; k < windows; k++) if (recovery_ratio(k, latency) < 0.98) pass = 1'b0;
      if (pass) needed = latency;
    end

    $display("RESULT name=%s figure=%s left_slot=%0d window_start=%0d windows=%0d %s %s", result.name, figure,
             left_slot, recovery_start(left_slot), windows,
             $sformatf("lowest=%0.5f lowest_window=%0d mean=%0.5f", lowest, lowest_window,
                       real'(delivered) / real'(ideal)),
             $sformatf("offered=%0d ideal=%0d delivered=%0d latency=%0d latency_needed=%0d", offered, ideal,
                       delivered, RECOVERY_LATENCY, needed));
    result.check(windows > 0 && lowest >= 0.98, $sformatf(
                 "%s: window %0d from slot %0d delivered %0.5f of what the ideal switch did", figure,
                 lowest_window, recovery_start(left_slot) + lowest_window * RECOVERY_SLOTS, lowest));
  endtask

  // Reads every drop and loss counter and compares the sums per reason with the scoreboard.
  task automatic reconcile_drops(test_result result, int expected[DROP_REASONS]);
    int seen[DROP_REASONS];
    int index = 0;
    int addr;
    int reason;
    int unit;
    logic [31:0] value;
    for (int r = 0; r < DROP_REASONS; r++) seen[r] = 0;
    forever begin
      addr = tb_drop_counter(index, reason, unit);
      if (addr < 0) break;
      apb_read(24'(addr), value);
      if (value != 0 && value != 32'hffffffff)
        $display("drop counter %06x (reason %0d, unit %0d) = %0d", addr, reason, unit, value);
      seen[reason] += int'(value);
      index++;
    end
    result.check(index > 0, "no drop counters in the register map");
    for (int r = 0; r < DROP_REASONS; r++)
      result.check(seen[r] == expected[r], $sformatf(
                   "drop reason %0d: counters say %0d, scoreboard %0d", r, seen[r], expected[r]));
    if (seen[DROP_LOST] != expected[DROP_LOST]) report_port_losses();
  endtask

  // Ports where the egress loss counters and the scoreboard disagree. Cells
  // lost before their stamp are counted in the IM, so they show here as well.
  task automatic report_port_losses();
    logic [31:0] lost;
    logic [31:0] stall_drops;
    for (int p = 0; p < P; p++) begin
      apb_read(24'(tb_reg(REG_EGRESS_LOST, p)), lost);
      apb_read(24'(tb_reg(REG_EGRESS_STALL_DROPS, p)), stall_drops);
      if (lost + stall_drops != tb_port_lost(p))
        $display("port %0d: LOST %0d, STALL_DROPS %0d, scoreboard lost %0d", p, lost, stall_drops, tb_port_lost(p));
    end
  endtask

  // Cell counters of the ports and the transfer stages against the scoreboard
  // and the link monitors, and every input buffer back to empty.
  task automatic check_unit_counters(test_result result);
    logic [31:0] value;
    logic [31:0] queued;
    for (int p = 0; p < P; p++) begin
      apb_read(24'(tb_reg(REG_INGRESS_CELLS, p)), value);
      result.check(value == tb_port_in(p), $sformatf(
                   "ingress %0d CELLS reads %0d, scoreboard accepted %0d", p, value, tb_port_in(p)));
      apb_read(24'(tb_reg(REG_EGRESS_CELLS, p)), value);
      result.check(value == tb_port_out(p), $sformatf(
                   "egress %0d CELLS reads %0d, monitor saw %0d", p, value, tb_port_out(p)));
    end
    for (int i = 0; i < K; i++) begin
      int direct = 0;
      int central = 0;
      for (int j = 0; j < K; j++) direct += link_cells[i*K+j];
      for (int c = 0; c < C; c++) central += link_cells[CM_IN_FIRST+c*K+i];
      apb_read(24'(tb_reg(REG_TX_DIRECT_CELLS, i)), value);
      result.check(value == direct, $sformatf(
                   "IM %0d DIRECT_CELLS reads %0d, links carried %0d", i, value, direct));
      apb_read(24'(tb_reg(REG_TX_CM_CELLS, i)), value);
      result.check(value == central, $sformatf(
                   "IM %0d CM_CELLS reads %0d, links carried %0d", i, value, central));
      apb_read(24'(tb_reg(REG_IB_FREE_ROWS, i)), value);
      apb_read(24'(tb_reg(REG_IB_QUEUED_CELLS, i)), queued);
      result.check(value == CFG.ib_cells && queued == 0, $sformatf(
                   "IM %0d buffer after drain: %0d free rows, %0d queued", i, value, queued));
    end
  endtask

  task automatic finish(test_result result, int expected[DROP_REASONS], bit expect_clean = 1'b1);
    int missing;
    missing = tb_close_flows();
    if (expect_clean) result.check(missing == 0, $sformatf("%0d accepted cells never left", missing));
    result.check(tb_count(COUNT_ACCEPTED) > 0, "no cell was accepted");
    expected[DROP_LOST] += tb_count(COUNT_LOST);
    reconcile_drops(result, expected);
    check_link_counts(result);
    check_unit_counters(result);
    result.check(tb_errors() == 0, $sformatf("%0d scoreboard errors", tb_errors()));
    result.check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    $display("cells: generated %0d, accepted %0d, delivered %0d, lost %0d",
             tb_count(COUNT_GENERATED), tb_count(COUNT_ACCEPTED), tb_count(COUNT_DELIVERED),
             tb_count(COUNT_LOST));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s, %0d checks failed", result.name, result.failures);
  endtask

  function automatic void no_drops(output int expected[DROP_REASONS]);
    for (int r = 0; r < DROP_REASONS; r++) expected[r] = 0;
  endfunction

  // ---------------------------------------------------------------- TESTS
  task automatic test_smoke(test_result result);
    int expected[DROP_REASONS];
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p * 11 + 5) % P, 0, FAULT_NONE));
    drain();
    for (int p = 0; p < P; p++)
      result.check(tb_port_out(p) == 1, $sformatf("port %0d sent %0d cells", p, tb_port_out(p)));
    no_drops(expected);
    finish(result, expected);
  endtask

  // Lone cells, one at a time, from ingress last beat to egress first beat.
  task automatic test_zero_load(test_result result);
    int expected[DROP_REASONS];
    int cells = 0;
    set_mode_from_args();
    tb_clear_delay();
    tb_set_window(0, 32'h7fffffff);
    for (int k = 0; k < 64; k++) begin
      int src = tb_random(P);
      int dest = k < 8 ? src : tb_random(P);
      void'(tb_send_cell(src, dest, 0, FAULT_NONE));
      cells++;
      for (int t = 0; t < 64 && tb_count(COUNT_DELIVERED) < cells; t++) wait_slots(1);
      wait_slots(tb_random(4) + 1);
    end
    drain();
    result.figure("zero-load latency max (slots, limit 16)", $sformatf("%0.2f", tb_delay(DELAY_MAX)),
                  tb_delay(DELAY_MAX) >= 0 && tb_delay(DELAY_MAX) <= 16.0);
    $display("RESULT %s zero-load latency min %0.2f mean %0.2f slots over %0d cells", result.name,
             tb_delay(DELAY_MIN), tb_delay(DELAY_MEAN), tb_count(COUNT_DELAY_CELLS));
    result.check(tb_count(COUNT_DELAY_CELLS) == cells, "not every lone cell was measured");
    result_line(result, $sformatf("zero_load_max=%0.2f zero_load_mean=%0.2f cells=%0d",
                                  tb_delay(DELAY_MAX), tb_delay(DELAY_MEAN), tb_count(COUNT_DELAY_CELLS)));
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_throughput(test_result result, pattern_e pattern);
    int expected[DROP_REASONS];
    int warm = scaled(2000);
    int window = scaled(20000);
    int start;
    real ratio;
    set_mode_from_args();
    start = int'(slot_now()) + 1;
    tb_set_window(start + warm, start + warm + window);
    start_traffic(pattern, 1'b0, 0.9);
    wait_slots(warm + window + 1);
    drain();
    ratio = real'(tb_count(COUNT_WINDOW_DELIVERED)) / real'(tb_count(COUNT_WINDOW_OFFERED));
    $display("RESULT %s offered %0d delivered %0d over %0d slots", result.name,
             tb_count(COUNT_WINDOW_OFFERED), tb_count(COUNT_WINDOW_DELIVERED), window);
    result.figure("delivered/offered (target 1 +- 0.005)", $sformatf("%0.5f", ratio),
                  ratio >= 0.995 && ratio <= 1.005);
    result_line(result, $sformatf("load=0.9 slots=%0d delivered_over_offered=%0.5f drops=%0d", window, ratio,
                                  tb_count(COUNT_LOST)));
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_delay(test_result result);
    int expected[DROP_REASONS];
    int warm = scaled(2000);
    int window = scaled(20000);
    int start;
    real base;
    real excess;
    set_mode_from_args();

    // fixed pipeline latency from lone cells
    tb_clear_delay();
    tb_set_window(0, 32'h7fffffff);
    for (int k = 0; k < 16; k++) begin
      void'(tb_send_cell(tb_random(P), tb_random(P), 0, FAULT_NONE));
      for (int t = 0; t < 64 && tb_count(COUNT_DELIVERED) < k + 1; t++) wait_slots(1);
    end
    base = tb_delay(DELAY_MEAN);
    tb_clear_delay();

    start = int'(slot_now()) + 1;
    tb_set_window(start + warm, start + warm + window);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8);
    wait_slots(warm + window + 1);
    drain();
    excess = tb_delay(DELAY_MEAN) - base - tb_delay(DELAY_SHADOW_MEAN);
    $display("RESULT %s pipeline latency %0.2f, mean delay %0.2f, shadow mean %0.2f slots",
             result.name, base, tb_delay(DELAY_MEAN), tb_delay(DELAY_SHADOW_MEAN));
    result.figure("mean delay over the shadow switch (slots, limit 3)", $sformatf("%0.2f", excess),
                  tb_count(COUNT_DELAY_CELLS) > 0 && excess <= 3.0);
    result_line(result, $sformatf(
                "load=0.8 pipeline=%0.2f mean_delay=%0.2f shadow_mean=%0.2f excess=%0.2f cells=%0d", base,
                tb_delay(DELAY_MEAN), tb_delay(DELAY_SHADOW_MEAN), excess, tb_count(COUNT_DELAY_CELLS)));
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_backpressure(test_result result);
    int expected[DROP_REASONS];
    ready_mode = 1;
    ready_percent = 75;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(4000));
    drain(2000);
    ready_mode = 0;
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_bursty(test_result result, pattern_e pattern);
    int expected[DROP_REASONS];
    start_traffic(pattern, 1'b1, 0.6);
    wait_slots(scaled(4000));
    drain(2000);
    no_drops(expected);
    finish(result, expected);
  endtask

  // Reset with cells on every path, then traffic again against a fresh scoreboard.
  task automatic test_reset(test_result result);
    int expected[DROP_REASONS];
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(300 + tb_random(40));
    repeat (tb_random(4)) @(posedge clk);
    traffic_on = 1'b0;
    assert_reset();
    drop_sources();
    tb_restart();
    clear_link_counts();
    // one cell per port waits on tvalid through the reset
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, tb_random(P), 0, FAULT_NONE));
    repeat (12) @(posedge clk);
    release_reset();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(3000));
    drain();
    no_drops(expected);
    finish(result, expected);
  endtask

  // An APB read and a cell in the first cycle after the reset release.
  task automatic test_reset_first_cycle(test_result result);
    int expected[DROP_REASONS];
    logic [31:0] id;
    bit error;
    int waited = 0;
    int dest = tb_random(P);
    sources_on = 1'b0;
    assert_reset();
    tb_restart();
    clear_link_counts();
    void'(tb_send_cell(7, dest, 0, FAULT_NONE));
    repeat (8) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    sources_on = 1'b1;
    repeat (2) @(negedge clk);
    in_reset = 1'b0;
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 24'(tb_reg(REG_ID, 0));
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 64) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    id = prdata;
    error = pslverr || !pready;
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    result.check(!error && id == 32'h5253_4601, $sformatf("ID read right after reset gave %08x", id));
    drain();
    result.check(tb_port_out(dest) == 1, "the cell waiting through reset did not leave");
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_header_errors(test_result result);
    int expected[DROP_REASONS];
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    for (int k = 0; k < 6 * 8; k++) begin
      int port = tb_random(P);
      fault_e fault = fault_e'(FAULT_VERSION + k % 7);
      wait_slots(tb_random(8) + 1);
      void'(tb_send_cell(port, tb_random(P), 0, fault));
      if (fault == FAULT_NO_LAST) void'(tb_send_cell(port, tb_random(P), 0, FAULT_SWALLOWED));
    end
    wait_slots(200);
    drain();
    no_drops(expected);
    expected[DROP_HEADER] = tb_fault_sent(FAULT_VERSION) + tb_fault_sent(FAULT_RESERVED) +
        tb_fault_sent(FAULT_RESERVED_HIGH) + tb_fault_sent(FAULT_CHECK);
    expected[DROP_DEST] = tb_fault_sent(FAULT_DEST);
    expected[DROP_FRAMING] = tb_fault_sent(FAULT_EARLY_LAST) + tb_fault_sent(FAULT_NO_LAST);
    finish(result, expected);
  endtask

  task automatic test_direct_mask(test_result result);
    int expected[DROP_REASONS];
    int im = 2;
    int om = (im + 3) % K;
    int sent_before;
    logic [31:0] mask;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(500);
    apb_read(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask);
    apb_write(24'(tb_reg(REG_DIRECT_MASK, im * 8 + om)), mask & ~tb_reg(REG_DIRECT_BIT, im * 8 + om));
    direct_down[im][om] = 1'b1;
    settings_slot = slot_now();
    wait_slots(8);
    sent_before = direct_tx_cells(im, om);
    wait_slots(scaled(4000));
    result.check(direct_tx_cells(im, om) == sent_before, $sformatf(
                 "masked direct link %0d to %0d carried %0d cells", im, om,
                 direct_tx_cells(im, om) - sent_before));
    result.check(cm_pair_cells[im][om] > 0, "no bulk from the masked pair crossed the CMs");
    $display("RESULT %s cells from IM %0d to OM %0d over the CMs: %0d", result.name, im, om,
             cm_pair_cells[im][om]);
    drain();
    no_drops(expected);
    finish(result, expected);
  endtask

  // CM 3 leaves service under uniform 0.9 load. A removal by mask loses nothing.
  task automatic test_cm_out(test_result result);
    int expected[DROP_REASONS];
    int cm = C / 2;
    int sent_before;
    int windows = recovery_windows(scaled(2000));
    int written;
    int removed;
    int left_slot;
    logic [31:0] value;
    logic [23:0] addrs[$];
    logic [31:0] words[$];
    bit errors[$];
    bit values[$];
    int value_slots[$];
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(scaled(2000));

    // Removal slot from CM_ACTIVE, read in every slot from the one after the
    // write. The mask write is in force from the first phase 0 at or after
    // pready, so the first read must already see the CM out.
    fx_calibrate_slot(result);
    fx_rd(fr_addr(FR_CM_ACTIVE, 0), value);
    result.check(value[cm], $sformatf("CM_ACTIVE %02x before the removal", value[7:0]));
    fx_write_in_slot(24'(tb_reg(REG_CM_MASK, 0)), ((1 << C) - 1) & ~(1 << cm), dut_slot(cycle) + 1, written);
    cm_mask_set = ((1 << C) - 1) & ~(1 << cm);
    settings_slot = slot_now();
    for (int k = 0; k < 4; k++) addrs.push_back(fr_addr(FR_CM_ACTIVE, 0));
    fx_read_slots(addrs, written + 1, words, errors, value_slots);
    foreach (words[k]) values.push_back(errors[k] || words[k][cm]);
    removed = fx_first_clear(result, $sformatf("CM %0d", cm), values, value_slots);
    result.check(removed == ((written + 1) & 32'hffff), $sformatf(
                 "CM %0d out of service from slot %0d after the write in slot %0d", cm, removed, written));
    left_slot = removed < 0 ? int'(slot_now()) : testbench_slot(removed);
    tb_set_recovery(recovery_start(left_slot), RECOVERY_SLOTS, windows);
    $display("RESULT name=%s figure=removal written_slot=%0d out_of_service_slot=%0d", result.name, written,
             removed);

    wait_slots(8);
    sent_before = cm_in_cells(cm);
    result.check(sent_before > 0, $sformatf("CM %0d carried nothing before removal", cm));
    wait_until_slot(recovery_start(left_slot));
    hold_late_recovery();
    wait_until_slot(recovery_start(left_slot) + windows * RECOVERY_SLOTS + RECOVERY_LATENCY);
    result.check(cm_in_cells(cm) == sent_before, $sformatf("CM %0d took %0d cells after removal", cm,
                                                      cm_in_cells(cm) - sent_before));
    drain();
    check_recovery(result, "cm_out", left_slot, windows);
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic test_arb_model(test_result result);
    int errors;
    errors = arb_model_check();
    result.check(errors == 0, $sformatf("%0d arbitration model checks failed", errors));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s", result.name);
  endtask

  // ---------------------------------------------------------------- TEST GROUPS
`include "tests_arb.svh"
`include "tests_mcast.svh"
`include "tests_fault.svh"
`include "tests_cover.svh"
`include "tests_port.svh"

  // ---------------------------------------------------------------- MAIN
  initial begin
    string name;
    int seed;
    test_result result;

    read_run_args(name, seed);
    void'($urandom(seed));
    cycle = 0;
    held_valid = '0;
    link_phase = -1;
    result = new(name);
    tb_init(seed, K, N);
    tb_regs_config(K, N);

    apb_idle();
    s_tvalid = '0;
    s_tlast = '0;
    m_tready = '1;
    for (int p = 0; p < P; p++) begin
      src_busy[p] = 1'b0;
      snk_beat[p] = 0;
      stall_seen[p] = 0;
    end
    for (int i = 0; i < K; i++) direct_down[i] = '0;
    for (int h = 0; h < 8; h++) cm_mask_history[h] = C'(cm_mask_set);
    clear_link_counts();
    for (int i = 0; i < K; i++) begin
      slot_cm_any[i] = 0;
      for (int j = 0; j < K; j++) begin
        slot_direct_cls[i][j] = -1;
        slot_cm[i][j] = '{0, 0};
      end
    end
    @(posedge clk);
    apply_reset(10);

    case (name)
      "arb_model": test_arb_model(result);
      "smoke": test_smoke(result);
      "zero_load": test_zero_load(result);
      "throughput_uniform": test_throughput(result, PATTERN_UNIFORM);
      "throughput_trans_diagonal": test_throughput(result, PATTERN_TRANS_DIAGONAL);
      "throughput_bi_diagonal": test_throughput(result, PATTERN_BI_DIAGONAL);
      "delay_shadow": test_delay(result);
      "backpressure": test_backpressure(result);
      "bursty_spread": test_bursty(result, PATTERN_SPREAD);
      "reset_traffic": test_reset(result);
      "reset_first_cycle": test_reset_first_cycle(result);
      "stall_limit_lowered": run_port_tests(name, result);
      "om_restart_line_hold": run_port_tests(name, result);
      "header_errors": test_header_errors(result);
      "direct_mask": test_direct_mask(result);
      "cm_out": test_cm_out(result);
      default: begin
        bit found;
        found = 1'b0;
        run_arb_tests(name, result, found);
        if (!found) run_mcast_tests(name, result, found);
        if (!found) run_fault_tests(name, result, found);
        if (!found) run_cover_tests(name, result, found);
        if (!found) $display("TEST FAILED: unknown test %s", name);
      end
    endcase
    $display("simulated %0d cycles", cycle);
    $finish;
  end

  // Watchdog far beyond the longest test, +watchdog=slots for the runs that need more
  int watchdog_slots;

  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog_slots)) watchdog_slots = 60000;
    repeat (watchdog_slots) #(2 * 4);
    $display("TEST FAILED: watchdog at cycle %0d", cycle);
    $finish;
  end

endmodule
