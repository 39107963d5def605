  // ---------------------------------------------------------------- FAULT MODEL
  import "DPI-C" function void tb_fx_cm_cell(int id, int cm);
  import "DPI-C" function void tb_fx_fail_cm(int cm);
  import "DPI-C" function int tb_fx_loss(int in_cm);
  import "DPI-C" function void tb_inject_fields(int lane, int phase, int bit_index, int interval);
  import "DPI-C" function int tb_inject_addr(int kind, int module_index, int index, int count, int step,
                                             output int data);
  import "DPI-C" function int tb_fault_reg(int which, int index);

  // Shared with rsf_tb_regs.c
  typedef enum int {
    INJ_DIRECT,
    INJ_CM_IN,
    INJ_CM_OUT,
    INJ_SETUP,
    INJ_REQUEST,
    INJ_GRANT,
    INJ_ACCEPT,
    INJ_CONFIRM,
    INJ_XOFF,
    INJ_IM_RAM,
    INJ_OM_RAM,
    INJ_CM_FAIL,
    INJ_CM_SILENT,
    INJ_STOP
  } inject_e;

  // Shared with rsf_tb_regs.c
  typedef enum int {
    FR_INJ_DONE,
    FR_INJ_COUNT,
    FR_CN_INJECTED,
    FR_CN_INJECT_REMAINING,
    FR_CM_FORWARDED,
    FR_CM_SETUP_PARITY_DROPS,
    FR_CM_COLLISION_DROPS,
    FR_CM_NO_SETUP_DROPS,
    FR_CM_CHECK_FAILS,
    FR_CM_SETUP_PARITY_ERRORS,
    FR_CM_LINK_ERRORS,  // index: CM * 16 + input
    FR_OB_WRONG_OM_DROPS,
    FR_OB_PLACEMENT_DROPS,
    FR_OB_ECC_CORRECTED,
    FR_OB_ECC_DROPS,
    FR_OB_PARITY_ERRORS,
    FR_OB_XOFF,
    FR_OB_MCAST_LOST,
    FR_OB_CRC_DROPS,  // index: OM * 16 + link
    FR_OB_LINK_ERRORS,  // index: OM * 16 + link
    FR_IB_WRITE_DROPS,
    FR_IB_PARITY_ERRORS,
    FR_IB_STATUS,
    FR_IB_QUEUED_CELLS,
    FR_TX_ECC_CORRECTED,
    FR_TX_ECC_DROPS,
    FR_IA_MSG_PARITY_ERRORS,
    FR_OA_MSG_PARITY_ERRORS,
    FR_EG_CRC_DROPS,
    FR_EG_MISROUTE_DROPS,
    FR_EG_LOST,
    FR_EG_REORDERED,
    FR_EG_STALL_DROPS,
    FR_CM_MASK,
    FR_CM_ACTIVE,
    FR_CM_TRIPPED,
    FR_DIRECT_MASK,
    FR_DIRECT_ACTIVE,
    FR_DIRECT_TRIPPED,
    FR_DIRECT_BIT,  // index: IM * 8 + OM
    FR_OM_MASK,
    FR_OM_ACTIVE,
    FR_ERR_WINDOW,
    FR_ERR_THRESHOLD,
    FR_FIRST_ERROR,
    FR_LOG_COUNT,
    FR_LOG,
    FR_EVENTS,
    FR_RESTART_CM,
    FR_IRQ_STATUS,
    FR_IRQ_ENABLE,
    FR_SLOT,
    FR_OB_XOFF_ON,
    FR_OB_XOFF_OFF,
    FR_OB_PORT_XOFF_ON,
    FR_RESTART_IM,
    FR_RESTART_OM,
    FR_MODULE_RESET,
    FR_IM_EPOCH,
    FR_IM_ACTIVE,
    FR_IB_OM_DROPS,
    FR_IB_MC_NO_PATH,
    FR_IN_NO_PATH,
    FR_IN_CELLS,
    FR_OB_FREE_ROWS
  } fault_reg_e;

  localparam int RAM_ROW_SINGLE = 0;
  localparam int RAM_ROW_DOUBLE = 1;
  localparam int RAM_POINTER = 2;
  localparam int BIT_DATA_LOW = 0;
  localparam int BIT_DATA_HIGH = 3;

  localparam int IRQ_LINK_TRIP = 0;
  localparam int IRQ_FATAL = 1;
  localparam int IRQ_CAPTURE = 2;
  localparam int IRQ_LINK_ERROR = 3;
  localparam int IRQ_ECC_CORRECTED = 4;
  localparam int IRQ_ECC_UNCORRECTABLE = 5;
  localparam int IRQ_MESSAGE = 6;

  localparam int EVENT_LINK = 0;
  localparam int EVENT_ECC_CORRECTED = 1;
  localparam int EVENT_ECC_UNCORRECTABLE = 2;
  localparam int EVENT_FATAL = 3;
  localparam int EVENT_MESSAGE = 4;
  localparam int EVENT_KINDS = 5;

  localparam int UNIT_IM = 0;
  localparam int UNIT_OM = 1;
  localparam int UNIT_CM = 2;

  localparam int OM_LINKS = K + C;
  localparam int MESSAGE_KINDS = 5;  // request, grant, accept, confirm, xoff

  // ---------------------------------------------------------------- APB SERVER
  // The fault tests hand their register accesses to one process. Verilator
  // inlines a task with timing into every call site, and one driver per
  // access made this file's share of the model several times its size.
  bit fx_apb_request = 1'b0;
  bit fx_apb_write;
  logic [23:0] fx_apb_addr;
  logic [31:0] fx_apb_data;

  initial
    forever begin
      wait (fx_apb_request);
      if (fx_apb_write) apb_write(fx_apb_addr, fx_apb_data);
      else apb_read(fx_apb_addr, fx_apb_data);
      fx_apb_request = 1'b0;
    end

  task automatic fx_rd(input logic [23:0] addr, output logic [31:0] value);
    fx_apb_addr = addr;
    fx_apb_write = 1'b0;
    fx_apb_request = 1'b1;
    wait (!fx_apb_request);
    value = fx_apb_data;
  endtask

  task automatic fx_wr(input logic [23:0] addr, input logic [31:0] data);
    fx_apb_addr = addr;
    fx_apb_data = data;
    fx_apb_write = 1'b1;
    fx_apb_request = 1'b1;
    wait (!fx_apb_request);
  endtask

  function automatic logic [23:0] fr_addr(fault_reg_e which, int index);
    return 24'(tb_fault_reg(int'(which), index));
  endfunction

  function automatic int event_cause(int kind);
    case (kind)
      EVENT_LINK: return IRQ_LINK_ERROR;
      EVENT_ECC_CORRECTED: return IRQ_ECC_CORRECTED;
      EVENT_ECC_UNCORRECTABLE: return IRQ_ECC_UNCORRECTABLE;
      EVENT_FATAL: return IRQ_FATAL;
      default: return IRQ_MESSAGE;
    endcase
  endfunction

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
          b = dut.u_core.cm_in[c][i];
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

  // ---------------------------------------------------------------- RECEIVER CHECK
  // The link rules of the receiving units applied to the beats they see, which
  // gives the link-error, CRC and setup counts every OM and CM must show.
  // Arrays are indexed like link_beat, and only receiving links are used.
  bit fx_checking = 1'b0;
  rsf_link_beat_t fx_im_cm_tx[C*K];  // CM * K + IM
  rsf_link_beat_t fx_cm_tx[C*K];  // CM * K + OM
  rsf_cm_setup_t fx_setup[C*K];  // CM * K + IM

  for (genvar c = 0; c < C; c++) begin : g_fx_cm
    for (genvar i = 0; i < K; i++) begin : g_fx_port
      assign fx_im_cm_tx[c*K+i] = dut.u_core.im_cm_tx[i][c];
      assign fx_cm_tx[c*K+i] = dut.u_core.cm_tx[c][i];
      assign fx_setup[c*K+i] = dut.u_core.cm_setup[c][i];
    end
  end

  int rx_link_errors[LINKS];
  int rx_crc_fails[LINKS];  // OM: CRC drops, CM: failed checks of forwarded cells
  int rx_marker_drops[LINKS];  // sync markers among the OM CRC drops
  int rx_setup_drops[LINKS];  // CM inputs only
  int rx_setup_errors[C];
  bit rx_setup_bad[C*K];
  bit rx_cell[LINKS];  // beat 0 of this slot was a cell or sync marker beat
  logic [1:0] rx_kind[LINKS];  // kind of that beat 0
  bit rx_synced[LINKS];  // a beat 0 was seen since the check started
  bit rx_broken[LINKS];
  bit rx_dropped[LINKS];
  logic [SIDE_W-1:0] rx_tag[LINKS];
  logic [BEAT_W-1:0] rx_data[LINKS][4];

  // Beats that differ between sender and receiver, by receiving link
  int hit_beats[LINKS];
  int hit_cells[LINKS];  // cells with at least one hit beat
  int hit_phase[LINKS];  // phase of the last hit at the sender
  bit hit_in_cell[LINKS];
  rsf_link_beat_t direct_sent[2][K*K];  // direct_tx one and two cycles back
  longint last_cell_cycle[LINKS];  // cycle of the last beat 0 of a cell

  // The shared link monitor run again on the receiving links, so the errors it
  // reports on links under injection can be told from the others.
  bit fx_excused[LINKS];
  int shadow_errors[LINKS];
  int shadow_pos[LINKS];
  logic [SIDE_W-1:0] shadow_tag[LINKS];
  bit shadow_sync[LINKS];
  logic [BEAT_W-1:0] shadow_data[LINKS][4];

  // Loop bounds held in variables, because Verilator unrolls a loop with
  // constant bounds and this body would then be compiled once per link.
  int rx_first = RX_FIRST;
  int rx_end = LINKS;

  function automatic int link_offset(int l);
    return (l >= RX_FIRST && l < CM_IN_FIRST) || l >= CM_OUT_FIRST ? CM_LATENCY : 0;
  endfunction

  function automatic rsf_link_beat_t sent_beat(int l);
    if (l < RX_FIRST) return link_beat[l];
    if (l < CM_IN_FIRST) return direct_sent[1][((l-RX_FIRST)%K)*K+(l-RX_FIRST)/K];
    if (l < CM_OUT_FIRST) return fx_im_cm_tx[l-CM_IN_FIRST];
    return fx_cm_tx[l-CM_OUT_FIRST];
  endfunction

  function automatic int dut_phase(longint at_cycle);
    return int'((at_cycle - longint'(link_phase)) & 3);
  endfunction

  always @(posedge clk) begin
    if (in_reset || !started || link_phase < 0) begin
      for (int l = 0; l < LINKS; l++) begin
        rx_cell[l] = 1'b0;
        rx_synced[l] = 1'b0;
        hit_in_cell[l] = 1'b0;
        shadow_pos[l] = 0;
      end
      for (int s = 0; s < C * K; s++) rx_setup_bad[s] = 1'b0;
    end else if (fx_checking) begin
      for (int l = rx_first; l < rx_end; l++) begin
        rsf_link_beat_t b;
        rsf_link_beat_t sent;
        int beat;
        bit error;
        b = link_beat[l];
        sent = sent_beat(l);
        beat = dut_phase(cycle - longint'(link_offset(l)));
        if (beat == 0) rx_synced[l] = 1'b1;

        // link errors by the receiver's rule
        error = 1'b0;
        if (b.kind != LINK_IDLE && b.kind != LINK_CELL && b.kind != SYNC_KIND) error = 1'b1;
        if (b.kind == LINK_IDLE && (b.data != IDLE_DATA || b.side != IDLE_SIDE)) error = 1'b1;
        if (b.kind == SYNC_KIND && (l >= CM_IN_FIRST || b.data != IDLE_DATA)) error = 1'b1;
        if (beat != 0 && b.kind == LINK_IDLE && rx_cell[l]) error = 1'b1;
        if (beat != 0 && b.kind != LINK_IDLE && (!rx_cell[l] || b.kind != rx_kind[l])) error = 1'b1;
        if ((beat == 1 || beat == 2) && (b.kind == LINK_CELL || b.kind == SYNC_KIND) && b.side != '0)
          error = 1'b1;
        if (error && rx_synced[l]) rx_link_errors[l]++;

        // cell verdict
        if (beat == 0) begin
          // A sync beat 0 with cell data is a flipped cell beat and starts no marker.
          rx_cell[l] = b.kind == LINK_CELL || (b.kind == SYNC_KIND && b.data == IDLE_DATA && l < CM_IN_FIRST);
          rx_kind[l] = b.kind;
          rx_broken[l] = 1'b0;
          rx_tag[l] = b.side;
          rx_dropped[l] = 1'b0;
          if (b.kind == LINK_CELL) last_cell_cycle[l] = cycle;
          if (rx_cell[l] && l >= CM_IN_FIRST && l < CM_OUT_FIRST && rx_setup_bad[l-CM_IN_FIRST]) begin
            rx_setup_drops[l]++;
            rx_dropped[l] = 1'b1;
          end
        end else if (rx_cell[l] && b.kind != rx_kind[l]) begin
          rx_broken[l] = 1'b1;
        end
        if (rx_cell[l]) rx_data[l][beat] = b.data;
        if (beat == 3 && rx_cell[l] && !rx_dropped[l] && rx_synced[l]) begin
          logic [31:0] crc;
          crc = tb_link_crc(rx_tag[l], {rx_data[l][3], rx_data[l][2], rx_data[l][1], rx_data[l][0]});
          if (rx_broken[l] || b.side[31:0] != crc) begin
            rx_crc_fails[l]++;
            if (rx_kind[l] == SYNC_KIND) rx_marker_drops[l]++;
          end
        end

        // hits, from the beat as its sender drove it
        if (beat == 0) hit_in_cell[l] = 1'b0;
        if (b != sent) begin
          hit_beats[l]++;
          hit_phase[l] = dut_phase(l < CM_IN_FIRST ? cycle - 2 : cycle);
          if (sent.kind == LINK_CELL && !hit_in_cell[l]) begin
            hit_cells[l]++;
            hit_in_cell[l] = 1'b1;
          end
        end

        // the shared monitor's own rules, counted per link
        if (b.kind == LINK_IDLE) begin
          if (b.data != IDLE_DATA || b.side != IDLE_SIDE) shadow_errors[l]++;
          if (shadow_pos[l] != 0) shadow_errors[l]++;
          shadow_pos[l] = 0;
        end else if (b.kind == LINK_CELL || (b.kind == SYNC_KIND && l < CM_IN_FIRST)) begin
          if (shadow_pos[l] == 0) begin
            if (int'(cycle[1:0]) != (link_phase + link_offset(l)) % 4) shadow_errors[l]++;
            shadow_tag[l]  = b.side;
            shadow_sync[l] = b.kind == SYNC_KIND;
          end else if (shadow_sync[l] != (b.kind == SYNC_KIND)) begin
            shadow_errors[l]++;
          end else if (shadow_pos[l] < 3 && b.side != '0) begin
            shadow_errors[l]++;
          end
          if (shadow_sync[l] && b.data != IDLE_DATA) shadow_errors[l]++;
          shadow_data[l][shadow_pos[l]] = b.data;
          if (shadow_pos[l] == 3) begin
            logic [31:0] crc;
            rsf_tag_t tag;
            crc = tb_link_crc(shadow_tag[l], {shadow_data[l][3], shadow_data[l][2], shadow_data[l][1],
                                              shadow_data[l][0]});
            if (b.side[31:0] != crc) shadow_errors[l]++;
            tag = rsf_tag_t'(shadow_tag[l]);
            if (shadow_sync[l] && (tag.mcast || tag.group != '0 || int'(tag.dest_om) != (l - RX_FIRST) / K))
              shadow_errors[l]++;
            if (l >= CM_IN_FIRST && l < CM_OUT_FIRST && int'(tag.src_port) / N != (l - CM_IN_FIRST) % K)
              shadow_errors[l]++;
            shadow_pos[l] = 0;
          end else begin
            shadow_pos[l]++;
          end
        end else begin
          shadow_errors[l]++;
        end
      end

      // cells starting on the sending side of the direct links
      for (int l = 0; l < RX_FIRST; l++)
        if (link_beat[l].kind == LINK_CELL && dut_phase(cycle) == 0) last_cell_cycle[l] = cycle;

      // setup parity in phase 3, for the cells of the next slot
      if (dut_phase(cycle) == 3)
        for (int s = 0; s < C * K; s++) begin
          rsf_cm_setup_t setup;
          setup = fx_setup[s];
          rx_setup_bad[s] = ^{setup.valid, setup.dest_om, setup.parity};
          if (rx_setup_bad[s]) rx_setup_errors[s/K]++;
        end
    end
    for (int l = 0; l < RX_FIRST; l++) begin
      direct_sent[1][l] <= direct_sent[0][l];
      direct_sent[0][l] <= link_beat[l];
    end
  end

  // The shadow monitor starts from the shared monitor's state, copied between
  // clock edges so that both take the next beat from the same place.
  task automatic fx_start_checks();
    @(negedge clk);
    rx_first = RX_FIRST;
    rx_end = LINKS;
    for (int l = 0; l < LINKS; l++) begin
      rx_synced[l] = 1'b0;
      shadow_pos[l] = link_pos[l];
      shadow_tag[l] = link_tag[l];
      shadow_sync[l] = link_sync[l];
      shadow_data[l] = link_data[l];
      rx_link_errors[l] = 0;
      rx_crc_fails[l] = 0;
      rx_marker_drops[l] = 0;
      rx_setup_drops[l] = 0;
      hit_beats[l] = 0;
      hit_cells[l] = 0;
      hit_phase[l] = -1;
      shadow_errors[l] = 0;
      fx_excused[l] = 1'b0;
      last_cell_cycle[l] = -1;
    end
    for (int c = 0; c < C; c++) rx_setup_errors[c] = 0;
    fx_checking = 1'b1;
  endtask

  function automatic int direct_rx_link(int im, int om);
    return RX_FIRST + om * K + im;
  endfunction

  function automatic int cm_in_link(int cm, int im);
    return CM_IN_FIRST + cm * K + im;
  endfunction

  function automatic int cm_out_link(int cm, int om);
    return CM_OUT_FIRST + cm * K + om;
  endfunction

  // The OM input link l of OM om, as a receiving link
  function automatic int om_link(int om, int l);
    return l < K ? direct_rx_link(l, om) : cm_out_link(l - K, om);
  endfunction

  function automatic void fx_excuse_cm(int cm);
    for (int k = 0; k < K; k++) begin
      fx_excused[cm_in_link(cm, k)] = 1'b1;
      fx_excused[cm_out_link(cm, k)] = 1'b1;
    end
  endfunction

  // Takes back the shared monitor's reports on links under injection. Their
  // beats are checked by the unit counters against the receiver check instead.
  task automatic fx_release_excused();
    int total = 0;
    for (int l = RX_FIRST; l < LINKS; l++) if (fx_excused[l]) total += shadow_errors[l];
    $display("link monitor reports on links under injection: %0d", total);
    monitor_errors -= total;
    fx_checking = 1'b0;
  endtask

  function automatic int hits_total();
    int total = 0;
    for (int l = RX_FIRST; l < LINKS; l++) total += hit_beats[l];
    return total;
  endfunction

  // Cells dropped on the links, as the OMs and CMs must count them
  function automatic int link_losses();
    int total = 0;
    for (int l = RX_FIRST; l < LINKS; l++) begin
      if (l < CM_IN_FIRST || l >= CM_OUT_FIRST) total += rx_crc_fails[l] - rx_marker_drops[l];
      else total += rx_setup_drops[l];
    end
    return total;
  endfunction

  // ---------------------------------------------------------------- SYNC MARKERS
  localparam int TX_SYNC_MARKERS_OFFSET = 'h10;  // from TX DIRECT_CELLS

  localparam int FLOWS = N * N * 2;  // source local port, destination local port, class

  int markers_sent[K];  // sync markers on the direct links of each IM since reset
  int marker_base[K];
  int marker_errors = 0;
  int marker_reset_slot[K] = '{default: -1};  // slot in which an IM's own reset clears its flags

  // Pending flags and next stamps of the unicast flows, per IM and OM, from
  // the cells on the transmit links
  bit flow_pending[K][K][FLOWS];
  logic [15:0] flow_stamp[K][K][FLOWS];
  bit flow_cleared[K][FLOWS];
  bit flow_set[K][FLOWS];
  int flow_count = FLOWS;

  function automatic int flow_of(rsf_tag_t tag);
    int destination = 0;
    for (int b = 0; b < N; b++) if (tag.dest_ports[b]) destination = b;
    return ((int'(tag.src_port) % N) * N + destination) * 2 + int'(tag.cls);
  endfunction

  task automatic marker_error(string what);
    marker_errors++;
    if (marker_errors <= 10) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  // A marker in slot T is picked from the flags left by the cells of T - 1.
  // A CM cell and a direct cell or marker of one flow in one slot leave it pending.
  always @(posedge clk) begin
    if (in_reset || !started) begin
      for (int i = 0; i < K; i++) begin
        markers_sent[i] = 0;
        for (int j = 0; j < K; j++)
          for (int f = 0; f < flow_count; f++) begin
            flow_pending[i][j][f] = 1'b0;
            flow_stamp[i][j][f] = '0;
          end
      end
    end else if (link_phase >= 0 && int'(cycle[1:0]) == link_phase) begin
      for (int i = 0; i < K; i++) begin
        if (marker_reset_slot[i] >= 0 && dut_slot(cycle) == marker_reset_slot[i]) begin
          for (int j = 0; j < K; j++) for (int f = 0; f < flow_count; f++) flow_pending[i][j][f] = 1'b0;
          marker_reset_slot[i] = -1;
        end
        for (int j = 0; j < K; j++)
          for (int f = 0; f < flow_count; f++) begin
            flow_cleared[j][f] = 1'b0;
            flow_set[j][f] = 1'b0;
          end

        // direct links, then the CM links in stamp order
        for (int j = 0; j < K; j++) begin
          rsf_link_beat_t b;
          rsf_tag_t tag;
          int f;
          b = link_beat[i*K+j];
          tag = rsf_tag_t'(b.side);
          f = flow_of(tag);
          if (b.kind == SYNC_KIND) begin
            markers_sent[i]++;
            if (!flow_pending[i][j][f])
              marker_error($sformatf("IM %0d sent a marker to OM %0d for flow %0d, which is not pending", i, j, f));
            else if (tag.seq != flow_stamp[i][j][f])
              marker_error($sformatf("IM %0d marker to OM %0d for flow %0d has stamp %0d, next cell takes %0d", i, j,
                                     f, tag.seq, flow_stamp[i][j][f]));
            flow_cleared[j][f] = 1'b1;
          end else if (b.kind == LINK_CELL && !tag.mcast) begin
            flow_cleared[j][f] = 1'b1;
            flow_stamp[i][j][f] = 16'(tag.seq + 1);
          end
        end
        for (int c = 0; c < C; c++) begin
          rsf_link_beat_t b;
          rsf_tag_t tag;
          b = fx_im_cm_tx[c*K+i];
          tag = rsf_tag_t'(b.side);
          if (b.kind == LINK_CELL && !tag.mcast) begin
            flow_set[tag.dest_om][flow_of(tag)] = 1'b1;
            flow_stamp[i][tag.dest_om][flow_of(tag)] = 16'(tag.seq + 1);
          end
        end
        for (int j = 0; j < K; j++)
          for (int f = 0; f < flow_count; f++)
            flow_pending[i][j][f] = (flow_pending[i][j][f] && !flow_cleared[j][f]) || flow_set[j][f];
      end
    end
  end

  function automatic int markers_total();
    int total = 0;
    for (int i = 0; i < K; i++) total += markers_sent[i];
    return total;
  endfunction

  // ---------------------------------------------------------------- SLOT NUMBERS
  int slot_base;  // fabric slot number less the testbench's, both from phase 0

  // The SLOT read starts in phase 1, clear of a slot boundary.
  task automatic fx_calibrate_slot(test_result result);
    logic [31:0] value;
    longint setup_cycle;
    @(negedge clk);
    result.check(link_phase >= 0, "slot numbers: no cell has set the link phase");
    while (dut_phase(cycle) != 0) @(negedge clk);
    setup_cycle = cycle + 1;
    fx_rd(fr_addr(FR_SLOT, 0), value);
    slot_base = int'(value[15:0]) - int'((setup_cycle - longint'(link_phase)) >>> 2);
  endtask

  function automatic int dut_slot(longint at_cycle);
    return (slot_base + int'((at_cycle - longint'(link_phase)) >>> 2)) & 32'hffff;
  endfunction

  function automatic int slot_after(int later, int earlier);
    return int'($signed(16'(later - earlier)));
  endfunction

  // ---------------------------------------------------------------- INJECTION
  int inject_slots_expected = 0;

  task automatic inject(test_result result, inject_e kind, int a, int b, int count);
    int data;
    int addr;
    for (int step = 0; step < 8; step++) begin
      addr = tb_inject_addr(int'(kind), a, b, count, step, data);
      if (addr == -1) break;
      if (addr < -1) begin
        result.check(1'b0, $sformatf("no error-injection register for %s", kind.name()));
        break;
      end
      fx_wr(24'(addr), 32'(data));
    end
    if (kind < INJ_CM_FAIL && count > 0) inject_slots_expected += count;
  endtask

  // Register values to check, read in one loop by fx_run_wants
  logic [23:0] want_addr[$];
  int want_value[$];
  string want_what[$];

  function automatic void want_reg(fault_reg_e which, int index, int expected, string what);
    want_addr.push_back(fr_addr(which, index));
    want_value.push_back(expected);
    want_what.push_back(what);
  endfunction

  task automatic fx_run_wants(test_result result);
    logic [31:0] value;
    foreach (want_addr[k]) begin
      fx_rd(want_addr[k], value);
      result.check(value == want_value[k], $sformatf("%s reads %0d, expected %0d", want_what[k], value,
                                                     want_value[k]));
    end
    want_addr.delete();
    want_value.delete();
    want_what.delete();
  endtask

  function automatic logic [31:0] cms_built();
    return (32'h1 << C) - 1;
  endfunction

  function automatic int popcount(logic [31:0] value);
    int ones = 0;
    for (int b = 0; b < 32; b++) ones += int'(value[b]);
    return ones;
  endfunction

  // One cell on every source and destination pair, so that a cell lost last
  // in its flow is followed by another and shows as a gap at the egress.
  task automatic fx_close_gaps();
    for (int s = 0; s < P; s++) for (int d = 0; d < P; d++) void'(tb_send_cell(s, d, 0, FAULT_NONE));
  endtask

  task automatic fx_burst(int im, int om, int rounds);
    for (int r = 0; r < rounds; r++)
      for (int l = 0; l < N; l++) void'(tb_send_cell(im * N + l, om * N + (l + r) % N, 0, FAULT_NONE));
  endtask

  task automatic fx_wait_cell(int l, int limit);
    longint seen = last_cell_cycle[l];
    for (int t = 0; t < limit && last_cell_cycle[l] == seen; t++) @(posedge clk);
  endtask

  // ---------------------------------------------------------------- EVENTS AND CAPTURE
  task automatic fx_clear_events();
    fx_wr(fr_addr(FR_FIRST_ERROR, 0), 0);
    fx_wr(fr_addr(FR_LOG_COUNT, 0), 0);
    for (int k = 0; k < EVENT_KINDS; k++) fx_wr(fr_addr(FR_EVENTS, k), 0);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
  endtask

  // First error, log, event counts and interrupt causes after one injection,
  // then the causes are cleared and the line must drop. A link of -1 is not checked.
  task automatic fx_check_events(test_result result, string what, int kind, int unit, int module_index,
                                 int link, int events[EVENT_KINDS], bit exact_links);
    logic [31:0] first;
    logic [31:0] entry;
    logic [31:0] count;
    logic [31:0] status;
    logic [31:0] enable;
    logic [7:0] causes;
    int total = 0;
    fx_rd(fr_addr(FR_FIRST_ERROR, 0), first);
    result.check(first[15] && int'(first[3:0]) == kind && int'(first[12:11]) == unit &&
                 int'(first[10:8]) == module_index && (link < 0 || int'(first[7:4]) == link), $sformatf(
                 "%s: FIRST_ERROR %08x, expected kind %0d unit %0d module %0d link %0d", what, first, kind,
                 unit, module_index, link));
    fx_rd(fr_addr(FR_LOG_COUNT, 0), count);
    fx_rd(fr_addr(FR_LOG, 0), entry);
    result.check(count > 0 && entry == first, $sformatf("%s: LOG_COUNT %0d, LOG[0] %08x", what, count, entry));
    causes = 8'h1 << IRQ_CAPTURE;
    for (int k = 0; k < EVENT_KINDS; k++) begin
      logic [31:0] value;
      fx_rd(fr_addr(FR_EVENTS, k), value);
      if (k != EVENT_LINK || exact_links)
        result.check(value == events[k], $sformatf("%s: EVENTS[%0d] reads %0d, expected %0d", what, k, value,
                                                   events[k]));
      else
        result.check(value >= events[k], $sformatf("%s: EVENTS[%0d] reads %0d, expected at least %0d", what,
                                                   k, value, events[k]));
      if (events[k] > 0) causes |= 8'h1 << event_cause(k);
      total += events[k];
    end
    if (exact_links)
      result.check(count == total, $sformatf("%s: LOG_COUNT %0d for %0d events", what, count, total));
    fx_rd(fr_addr(FR_IRQ_STATUS, 0), status);
    fx_rd(fr_addr(FR_IRQ_ENABLE, 0), enable);
    result.check(status[7:0] == causes, $sformatf("%s: IRQ_STATUS %02x, expected %02x", what, status[7:0],
                                                  causes));
    result.check(irq == ((status & enable) != 0), $sformatf("%s: irq_o %0d with IRQ_STATUS %02x", what, irq,
                                                             status[7:0]));
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), status);
    fx_rd(fr_addr(FR_IRQ_STATUS, 0), status);
    @(negedge clk);
    result.check(status[7:0] == 0 && !irq, $sformatf("%s: IRQ_STATUS %02x and irq_o %0d after the clear", what,
                                                     status[7:0], irq));
    fx_wr(fr_addr(FR_FIRST_ERROR, 0), 0);
    fx_wr(fr_addr(FR_LOG_COUNT, 0), 0);
    for (int k = 0; k < EVENT_KINDS; k++) fx_wr(fr_addr(FR_EVENTS, k), 0);
  endtask

  // ---------------------------------------------------------------- RECONCILIATION
  // Expected unit counts that the receiver check cannot see
  int want_ob_corrected[K];
  int want_ob_ecc_drops[K];
  int want_ob_parity[K];
  int want_tx_corrected[K];
  int want_tx_ecc_drops[K];
  int want_ib_parity[K];
  int want_ia_parity[K];
  int want_oa_parity[K];
  int want_om_drops[K];
  int want_mc_no_path[K];
  int want_cn_injected[MESSAGE_KINDS];
  int want_reason_losses;  // cells lost before their stamp, read from reason counters a reset has since cleared

  // Counts each unit counter had when the module's own reset cleared it
  int in_base[P];
  int direct_base[K];
  int central_base[K];
  int out_base[P];

  // The end of every new fault test runs once, from run_fault_tests, so the
  // counter checks are compiled once.
  bit fx_end_pending = 1'b0;
  int fx_expected[DROP_REASONS];

  function automatic void fx_end(int expected[DROP_REASONS]);
    fx_expected = expected;
    fx_end_pending = 1'b1;
  endfunction

  task automatic fx_clear_wants();
    for (int m = 0; m < K; m++) begin
      want_ob_corrected[m] = 0;
      want_ob_ecc_drops[m] = 0;
      want_ob_parity[m] = 0;
      want_tx_corrected[m] = 0;
      want_tx_ecc_drops[m] = 0;
      want_ib_parity[m] = 0;
      want_ia_parity[m] = 0;
      want_oa_parity[m] = 0;
      want_om_drops[m] = 0;
      want_mc_no_path[m] = 0;
    end
    for (int k = 0; k < MESSAGE_KINDS; k++) want_cn_injected[k] = 0;
    for (int p = 0; p < P; p++) begin
      in_base[p]  = 0;
      out_base[p] = 0;
    end
    want_reason_losses = 0;
    for (int i = 0; i < K; i++) begin
      direct_base[i] = 0;
      central_base[i] = 0;
      marker_base[i] = 0;
    end
    inject_slots_expected = 0;
  endtask

  // Every per-hop drop and error counter against the receiver check and the
  // injections made, and the scoreboard's losses against the drops that lose a cell.
  task automatic fx_reconcile(test_result result);
    int losses = link_losses() + want_reason_losses;
    for (int j = 0; j < K; j++) begin
      for (int l = 0; l < OM_LINKS; l++) begin
        want_reg(FR_OB_CRC_DROPS, j * 16 + l, rx_crc_fails[om_link(j, l)],
                  $sformatf("OM %0d CRC_DROPS[%0d]", j, l));
        want_reg(FR_OB_LINK_ERRORS, j * 16 + l, rx_link_errors[om_link(j, l)],
                  $sformatf("OM %0d LINK_ERRORS[%0d]", j, l));
      end
      want_reg(FR_OB_WRONG_OM_DROPS, j, 0, $sformatf("OM %0d WRONG_OM_DROPS", j));
      want_reg(FR_OB_PLACEMENT_DROPS, j, 0, $sformatf("OM %0d PLACEMENT_DROPS", j));
      want_reg(FR_OB_ECC_CORRECTED, j, want_ob_corrected[j], $sformatf("OM %0d ECC_CORRECTED", j));
      want_reg(FR_OB_ECC_DROPS, j, want_ob_ecc_drops[j], $sformatf("OM %0d ECC_DROPS", j));
      want_reg(FR_OB_PARITY_ERRORS, j, want_ob_parity[j], $sformatf("OM %0d PARITY_ERRORS", j));
      want_reg(FR_OA_MSG_PARITY_ERRORS, j, want_oa_parity[j], $sformatf("OM %0d MSG_PARITY_ERRORS", j));
      want_reg(FR_OB_MCAST_LOST, j, 0, $sformatf("OM %0d MCAST_LOST", j));
      losses += want_ob_ecc_drops[j];
    end
    for (int c = 0; c < C; c++) begin
      int checks = 0;
      int setup_drops = 0;
      for (int i = 0; i < K; i++) begin
        want_reg(FR_CM_LINK_ERRORS, c * 16 + i, rx_link_errors[cm_in_link(c, i)],
                  $sformatf("CM %0d LINK_ERRORS[%0d]", c, i));
        checks += rx_crc_fails[cm_in_link(c, i)];
        setup_drops += rx_setup_drops[cm_in_link(c, i)];
      end
      want_reg(FR_CM_CHECK_FAILS, c, checks, $sformatf("CM %0d CHECK_FAILS", c));
      want_reg(FR_CM_SETUP_PARITY_DROPS, c, setup_drops, $sformatf("CM %0d SETUP_PARITY_DROPS", c));
      want_reg(FR_CM_SETUP_PARITY_ERRORS, c, rx_setup_errors[c],
                $sformatf("CM %0d SETUP_PARITY_ERRORS", c));
      want_reg(FR_CM_COLLISION_DROPS, c, 0, $sformatf("CM %0d COLLISION_DROPS", c));
      want_reg(FR_CM_NO_SETUP_DROPS, c, 0, $sformatf("CM %0d NO_SETUP_DROPS", c));
    end
    for (int i = 0; i < K; i++) begin
      want_reg(FR_IB_WRITE_DROPS, i, 0, $sformatf("IM %0d WRITE_DROPS", i));
      want_reg(FR_IB_PARITY_ERRORS, i, want_ib_parity[i], $sformatf("IM %0d PARITY_ERRORS", i));
      want_reg(FR_TX_ECC_CORRECTED, i, want_tx_corrected[i], $sformatf("IM %0d ECC_CORRECTED", i));
      want_reg(FR_TX_ECC_DROPS, i, want_tx_ecc_drops[i], $sformatf("IM %0d ECC_DROPS", i));
      want_reg(FR_IA_MSG_PARITY_ERRORS, i, want_ia_parity[i], $sformatf("IM %0d MSG_PARITY_ERRORS", i));
      want_reg(FR_IB_OM_DROPS, i, want_om_drops[i], $sformatf("IM %0d OM_DROPS", i));
      want_reg(FR_IB_MC_NO_PATH, i, want_mc_no_path[i], $sformatf("IM %0d MC_NO_PATH", i));
      losses += want_tx_ecc_drops[i];
    end
    for (int p = 0; p < P; p++) begin
      want_reg(FR_EG_CRC_DROPS, p, 0, $sformatf("egress %0d CRC_DROPS", p));
      want_reg(FR_EG_MISROUTE_DROPS, p, 0, $sformatf("egress %0d MISROUTE_DROPS", p));
      want_reg(FR_EG_REORDERED, p, 0, $sformatf("egress %0d REORDERED", p));
      want_reg(FR_EG_STALL_DROPS, p, 0, $sformatf("egress %0d STALL_DROPS", p));
    end
    for (int k = 0; k < MESSAGE_KINDS; k++)
      want_reg(FR_CN_INJECTED, k, want_cn_injected[k], $sformatf("control network INJECTED[%0d]", k));
    want_reg(FR_INJ_DONE, 0, inject_slots_expected, "INJ_DONE");
    fx_run_wants(result);
    result.check(tb_count(COUNT_LOST) == losses, $sformatf(
                 "scoreboard lost %0d cells, the drops that lose one add up to %0d", tb_count(COUNT_LOST), losses));
    $display("RESULT name=%s figure=losses scoreboard=%0d counted=%0d hit_beats=%0d", result.name,
             tb_count(COUNT_LOST), losses, hits_total());
  endtask

  // ---------------------------------------------------------------- MASK TIMING
  // Back-to-back reads that start in phase 0 of consecutive slots, so each one
  // returns the value of exactly one slot. The testbench driver leaves a cycle
  // between accesses, which would let the reads drift across slot boundaries.
  task automatic fx_read_each_slot(logic [23:0] addr, logic [31:0] bit_mask, int slots, ref bit values[$],
                                   ref int value_slots[$]);
    logic [31:0] data;
    int waited;
    values.delete();
    value_slots.delete();
    @(negedge clk);
    while (dut_phase(cycle) != 0) @(negedge clk);
    for (int k = 0; k < slots; k++) begin
      value_slots.push_back(dut_slot(cycle));
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = addr;
      @(negedge clk);
      penable = 1'b1;
      waited = 0;
      #0.9;
      while (!pready && waited < 16) begin
        @(negedge clk);
        #0.9;
        waited++;
      end
      data = prdata;
      if (!pready || pslverr) monitor_error($sformatf("APB read of %06x failed", addr));
      values.push_back((data & bit_mask) != 0);
      @(negedge clk);
      penable = 1'b0;
      while (dut_phase(cycle) != 0) begin
        psel = 1'b0;
        @(negedge clk);
      end
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // The slot in which a bit first read 0, after which it must stay 0, or -1
  function automatic int fx_first_clear(test_result result, string what, bit values[$], int value_slots[$]);
    int removed = -1;
    foreach (values[k]) begin
      if (removed < 0 && !values[k]) removed = value_slots[k];
      if (removed >= 0 && values[k])
        result.check(1'b0, $sformatf("%s back in service in slot %0d after leaving in slot %0d", what,
                                     value_slots[k], removed));
    end
    return removed;
  endfunction

  // ---------------------------------------------------------------- FAULT TESTS
  // A CM fails on every link under uniform 0.9 and its error rate takes it out of service.
  task automatic test_fault_failover(test_result result);
    int expected[DROP_REASONS];
    int cm = C / 2;
    int warm = scaled(2000);
    int windows = recovery_windows(scaled(2000));
    int threshold;
    int err_window;
    int removed;
    int left_slot;
    int error_slot;
    int entered = 0;
    int dropped = 0;
    int last_cell = -1;
    bit values[$];
    int value_slots[$];
    logic [31:0] value;
    logic [31:0] first;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    fx_watch = 1'b1;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(warm);
    fx_start_checks();
    fx_excuse_cm(cm);
    fx_calibrate_slot(result);

    // fresh error window, then every link of the CM fails
    fx_rd(fr_addr(FR_ERR_THRESHOLD, 0), value);
    threshold = int'(value[7:0]);
    fx_rd(fr_addr(FR_ERR_WINDOW, 0), value);
    err_window = int'(value[15:0]);
    result.check(threshold > 0 && (err_window == 0 || err_window > threshold + 2), $sformatf(
                 "ERR_THRESHOLD %0d and ERR_WINDOW %0d cannot trip a failing CM", threshold, err_window));
    fx_wr(fr_addr(FR_ERR_WINDOW, 0), err_window);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_LINK_TRIP);
    fx_clear_events();
    tb_fx_fail_cm(cm);
    inject(result, INJ_CM_FAIL, cm, 0, 1);
    fx_read_each_slot(fr_addr(FR_CM_ACTIVE, 0), 32'h1 << cm, threshold + 16, values, value_slots);
    removed = fx_first_clear(result, $sformatf("CM %0d", cm), values, value_slots);

    // trip timing against the first error
    fx_rd(fr_addr(FR_FIRST_ERROR, 0), first);
    error_slot = int'(first[31:16]);
    result.check(first[15] && int'(first[3:0]) == EVENT_LINK &&
                 ((int'(first[12:11]) == UNIT_CM && int'(first[10:8]) == cm) ||
                  (int'(first[12:11]) == UNIT_OM && int'(first[7:4]) == K + cm)), $sformatf(
                 "FIRST_ERROR %08x is not a link error of CM %0d", first, cm));
    result.check(removed >= 0, $sformatf("CM %0d still in service %0d slots after it failed", cm,
                                         threshold + 16));
    result.check(removed < 0 || slot_after(removed, error_slot) == threshold + 1, $sformatf(
                 "CM %0d left service in slot %0d, first error in slot %0d, threshold %0d", cm, removed,
                 error_slot, threshold));
    $display("RESULT name=%s figure=trip first_error_slot=%0d out_of_service_slot=%0d threshold=%0d",
             result.name, error_slot, removed, threshold);
    fx_rd(fr_addr(FR_CM_TRIPPED, 0), value);
    result.check(value[cm], $sformatf("CM_TRIPPED %08x lacks CM %0d", value, cm));
    fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
    result.check(value[IRQ_LINK_TRIP] && irq, $sformatf("IRQ_STATUS %02x, irq_o %0d after the trip", value[7:0],
                                                        irq));

    // windows from 64 slots after the CM left service, and its links quiet again
    left_slot = removed < 0 ? int'(slot_now()) : testbench_slot(removed);
    result.check(slot_now() < longint'(recovery_start(left_slot)), $sformatf(
                 "windows from slot %0d set up only in slot %0d", recovery_start(left_slot), slot_now()));
    tb_set_recovery(recovery_start(left_slot), RECOVERY_SLOTS, windows);
    wait_slots(8);
    inject(result, INJ_CM_FAIL, cm, 0, 0);
    wait_until_slot(recovery_start(left_slot));
    hold_late_recovery();
    wait_until_slot(recovery_start(left_slot) + windows * RECOVERY_SLOTS + RECOVERY_LATENCY);
    for (int i = 0; i < K; i++) begin
      entered += hit_cells[cm_in_link(cm, i)];
      if (last_cell_cycle[cm_in_link(cm, i)] >= 0 &&
          (last_cell < 0 || slot_after(dut_slot(last_cell_cycle[cm_in_link(cm, i)]), last_cell) > 0))
        last_cell = dut_slot(last_cell_cycle[cm_in_link(cm, i)]);
    end
    for (int j = 0; j < K; j++) dropped += rx_crc_fails[cm_out_link(cm, j)];
    result.check(removed < 0 || slot_after(last_cell, removed) <= 2, $sformatf(
                 "CM %0d carried a cell in slot %0d, out of service from slot %0d", cm, last_cell, removed));
    fx_close_gaps();
    drain();
    check_recovery(result, "failover", left_slot, windows);

    // losses only inside the failed CM, each one counted
    void'(tb_close_flows());
    $display("RESULT name=%s figure=failover_lost inside=%0d elsewhere=%0d entered_failing=%0d om_crc_drops=%0d",
             result.name, tb_fx_loss(1), tb_fx_loss(0), entered, dropped);
    result.check(entered > 0, $sformatf("no cell entered CM %0d while it failed", cm));
    result.check(tb_fx_loss(0) == 0, $sformatf("%0d cells lost that never entered CM %0d", tb_fx_loss(0), cm));
    result.check(tb_fx_loss(1) == dropped && dropped >= entered, $sformatf(
                 "%0d cells lost in CM %0d, %0d dropped by the OMs on its links, %0d entered it failing",
                 tb_fx_loss(1), cm, dropped, entered));
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_watch = 1'b0;
    fx_end(expected);
  endtask

  // A CM fails under uniform 0.9 and the sources stop two slots later, so
  // the last cells of many flows are lost inside it with nothing behind them.
  // Only the sync markers let the egress count those trailing losses.
  task automatic test_fault_trailing_loss(test_result result);
    int expected[DROP_REASONS];
    int cm = C / 2;
    int removed;
    int egress_lost = 0;
    logic [31:0] value;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    fx_watch = 1'b1;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(300);
    fx_start_checks();
    fx_excuse_cm(cm);
    fx_calibrate_slot(result);
    fx_rd(fr_addr(FR_ERR_THRESHOLD, 0), value);
    result.check(value[7:0] != 0, "ERR_THRESHOLD 0 never trips");
    fx_rd(fr_addr(FR_ERR_WINDOW, 0), value);
    fx_wr(fr_addr(FR_ERR_WINDOW, 0), value);
    fx_clear_events();

    // fail, go quiet, trip
    tb_fx_fail_cm(cm);
    inject(result, INJ_CM_FAIL, cm, 0, 1);
    wait_slots(2);
    traffic_on = 1'b0;
    fx_slot_of_bit(fr_addr(FR_CM_ACTIVE, 0), 32'h1 << cm, 1'b0, 64, removed);
    result.check(removed >= 0, $sformatf("CM %0d still in service 64 slots after it failed", cm));
    inject(result, INJ_CM_FAIL, cm, 0, 0);

    // no cell follows, so every gap must come from a sync marker
    drain();
    wait_slots(64);
    void'(tb_close_flows());
    for (int p = 0; p < P; p++) begin
      fx_rd(fr_addr(FR_EG_LOST, p), value);
      egress_lost += int'(value);
    end
    $display("RESULT name=%s figure=trailing_loss lost=%0d inside=%0d elsewhere=%0d egress_lost=%0d %s",
             result.name, tb_count(COUNT_LOST), tb_fx_loss(1), tb_fx_loss(0), egress_lost,
             $sformatf("removed=%0d markers=%0d", removed, markers_total()));
    result.check(markers_total() > 0, "no sync marker was sent");
    result.check(tb_count(COUNT_LOST) > 0, $sformatf("no cell was lost in CM %0d", cm));
    result.check(tb_fx_loss(0) == 0, $sformatf("%0d cells lost that never entered CM %0d", tb_fx_loss(0), cm));
    result.check(egress_lost == tb_count(COUNT_LOST), $sformatf(
                 "egress LOST counts %0d of the %0d cells lost in CM %0d", egress_lost, tb_count(COUNT_LOST), cm));
    fx_watch = 1'b0;
    fx_end(expected);
  endtask

  // CM mask writes at random phases under load, so removals meet accepted matches.
  task automatic test_fault_cm_remove_match(test_result result);
    int expected[DROP_REASONS];
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    fx_start_checks();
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
    fx_end(expected);
  endtask

  // y steps down by one CM at a time to C - 2 and back under load; bulks follow.
  // +mode and +iters choose the request mode (threshold with one iteration by default).
  task automatic test_fault_y_steps(test_result result);
    int expected[DROP_REASONS];
    int steps[$];
    logic [31:0] mask;
    set_mode_from_args();
    for (int y = C; y >= (C > 2 ? C - 2 : 1); y--) steps.push_back(y);
    for (int y = steps[steps.size()-1] + 1; y <= C; y++) steps.push_back(y);
    fx_clear_wants();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    fx_start_checks();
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

      // One pair loaded well past y, because uniform 0.9 in eager mode with
      // two iterations forms a bulk of 7 only about once in 1,500 slots.
      fx_burst(s % K, (s + 1) % K, 4);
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
    fx_end(expected);
  endtask

  // A direct link fails by injection while bulk unloads to its OM continue.
  task automatic test_fault_direct(test_result result);
    int expected[DROP_REASONS];
    int im = K > 2 ? 2 : 0;
    int om = (im + 3) % K;
    int link = direct_rx_link(im, om);
    int threshold;
    int removed;
    int error_slot;
    int sent_after;
    int pair_after;
    int bulk_after = 0;
    int bulk_now = 0;
    int last_cell;
    bit values[$];
    int value_slots[$];
    logic [31:0] value;
    logic [31:0] first;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.8);
    wait_slots(300);
    fx_start_checks();
    fx_excused[link] = 1'b1;
    fx_calibrate_slot(result);

    // fresh error window, then a hit on the link in every slot
    fx_rd(fr_addr(FR_ERR_THRESHOLD, 0), value);
    threshold = int'(value[7:0]);
    result.check(threshold > 0, "ERR_THRESHOLD 0 never trips");
    fx_rd(fr_addr(FR_ERR_WINDOW, 0), value);
    fx_wr(fr_addr(FR_ERR_WINDOW, 0), value);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_LINK_TRIP);
    fx_clear_events();
    tb_inject_fields(0, 1, BIT_DATA_LOW, 1);
    inject(result, INJ_DIRECT, im, om, -1);
    fx_read_each_slot(fr_addr(FR_DIRECT_ACTIVE, im), 32'(tb_fault_reg(int'(FR_DIRECT_BIT), im * 8 + om)),
                      2 * threshold + 16, values, value_slots);
    removed = fx_first_clear(result, $sformatf("direct link %0d to %0d", im, om), values, value_slots);
    inject(result, INJ_STOP, 0, 0, 0);
    direct_down[im][om] = 1'b1;
    settings_slot = slot_now();
    wait_slots(2);
    inject_slots_expected = hit_beats[link];

    // A hit on a cell is seen at the CRC check a slot later than a hit on an
    // idle beat, so errored slots can merge and the trip can come later than
    // threshold slots after the first error.
    fx_rd(fr_addr(FR_FIRST_ERROR, 0), first);
    error_slot = int'(first[31:16]);
    result.check(first[15] && int'(first[3:0]) == EVENT_LINK && int'(first[12:11]) == UNIT_OM &&
                 int'(first[10:8]) == om && int'(first[7:4]) == im, $sformatf(
                 "FIRST_ERROR %08x is not the direct link from IM %0d at OM %0d", first, im, om));
    result.check(removed >= 0, $sformatf("direct link %0d to %0d never left service", im, om));
    result.check(removed < 0 || (slot_after(removed, error_slot) >= threshold + 1 &&
                 slot_after(removed, error_slot) <= 2 * threshold + 2), $sformatf(
                 "direct link left service in slot %0d, first error in slot %0d, threshold %0d", removed,
                 error_slot, threshold));
    $display("RESULT name=%s figure=trip first_error_slot=%0d out_of_service_slot=%0d threshold=%0d hits=%0d",
             result.name, error_slot, removed, threshold, hit_beats[link]);
    fx_rd(fr_addr(FR_DIRECT_TRIPPED, im), value);
    result.check((value & tb_fault_reg(int'(FR_DIRECT_BIT), im * 8 + om)) != 0, $sformatf(
                 "DIRECT_TRIPPED %08x lacks the link from IM %0d to OM %0d", value, im, om));
    fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
    result.check(value[IRQ_LINK_TRIP] && irq, $sformatf("IRQ_STATUS %02x, irq_o %0d after the trip", value[7:0],
                                                        irq));

    // the pair and every other IM keep unloading to the OM over the CMs
    sent_after = direct_tx_cells(im, om);
    pair_after = cm_pair_cells[im][om];
    for (int i = 0; i < K; i++) bulk_after += cm_pair_cells[i][om];
    wait_slots(scaled(3000));
    for (int i = 0; i < K; i++) bulk_now += cm_pair_cells[i][om];
    last_cell = dut_slot(last_cell_cycle[im * K + om]);
    result.check(removed < 0 || slot_after(last_cell, removed) <= 2, $sformatf(
                 "direct link carried a cell in slot %0d, out of service from slot %0d", last_cell, removed));
    result.check(direct_tx_cells(im, om) == sent_after, "the tripped direct link still carried cells");
    result.check(cm_pair_cells[im][om] > pair_after, "no bulk from the pair crossed the CMs after the trip");
    result.check(bulk_now > bulk_after, "no bulk reached the OM after the trip");
    $display("RESULT name=%s figure=after_trip pair_cells_over_cms=%0d om_cells_over_cms=%0d", result.name,
             cm_pair_cells[im][om] - pair_after, bulk_now - bulk_after);
    fx_close_gaps();
    drain();
    void'(tb_close_flows());
    result.check(tb_count(COUNT_LOST) == hit_cells[link], $sformatf(
                 "%0d cells lost, %0d cells were hit on the link", tb_count(COUNT_LOST), hit_cells[link]));
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- HEAD OF A BULK
  int head_id = -1;
  int head_im = -1;
  int head_om = -1;
  bit head_seen;
  int head_bulk_slot;
  logic [C-1:0] head_bulk_cms;  // CMs that carried a cell of the first bulk

  always @(posedge clk) begin
    if (fx_checking && !in_reset && link_phase >= 0 && head_id >= 0 && dut_phase(cycle) == 0) begin
      automatic logic [C-1:0] used = '0;
      for (int l = 0; l < RX_FIRST; l++)
        if (link_beat[l].kind == LINK_CELL && int'(link_beat[l].data[159:128]) == head_id) head_seen = 1'b1;
      for (int c = 0; c < C; c++) begin
        rsf_link_beat_t b;
        rsf_tag_t tag;
        b = fx_im_cm_tx[c*K+head_im];
        tag = rsf_tag_t'(b.side);
        if (b.kind == LINK_CELL && int'(b.data[159:128]) == head_id) head_seen = 1'b1;
        if (b.kind == LINK_CELL && int'(tag.dest_om) == head_om) used[c] = 1'b1;
      end
      if (used != '0 && head_bulk_slot < 0) begin
        head_bulk_slot = dut_slot(cycle);
        head_bulk_cms = used;
      end
    end
  end

  // An uncorrectable row under the head cell of a bulk: that cell alone is
  // dropped and counted, and the rest of its run still goes on the CMs.
  task automatic test_fault_ecc_head(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int om = (im + 1) % K;
    int blocker = (im + 2) % K;
    int blocked_port = om * N + N - 1;
    int queued = 1 + 3 * N;
    int events[EVENT_KINDS];
    logic [31:0] xoff_on;
    logic [31:0] xoff_off;
    logic [31:0] port_xoff_on;
    logic [31:0] value;
    logic [31:0] mask;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p + 5) % P, 0, FAULT_NONE));
    drain();
    fx_start_checks();
    fx_calibrate_slot(result);

    // every cell of the pair goes over the CMs
    fx_rd(fr_addr(FR_DIRECT_MASK, im), mask);
    fx_wr(fr_addr(FR_DIRECT_MASK, im), mask & ~tb_fault_reg(int'(FR_DIRECT_BIT), im * 8 + om));
    direct_down[im][om] = 1'b1;
    settings_slot = slot_now();

    // Class 0 of the OM is held in xoff by cells for a stalled port, so the
    // pair's cells queue up behind the head and leave as one full bulk. The
    // port's transmit FIFO and egress stage take the first few cells out of
    // the class occupancy, so more are sent than they can hold.
    fx_rd(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);
    fx_rd(fr_addr(FR_OB_XOFF_OFF, 0), xoff_off);
    fx_rd(fr_addr(FR_OB_PORT_XOFF_ON, 0), port_xoff_on);
    fx_wr(fr_addr(FR_OB_XOFF_ON, 0), 1);
    fx_wr(fr_addr(FR_OB_XOFF_OFF, 0), 0);
    fx_wr(fr_addr(FR_OB_PORT_XOFF_ON, 0), 1);
    stalled_ports = '0;
    stalled_ports[blocked_port] = 1'b1;
    ready_mode = 2;
    for (int k = 0; k < 12; k++) void'(tb_send_cell(blocker * N, blocked_port, 0, FAULT_NONE));
    wait_slots(40);
    fx_rd(fr_addr(FR_OB_XOFF, om), value);
    result.check(value[0], $sformatf("OM %0d not in xoff on class 0 with its port %0d stalled, OB_XOFF %08x", om,
                                     blocked_port, value));

    // the next row written in the IM is the head
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'hff);
    fx_clear_events();
    inject(result, INJ_IM_RAM, im, RAM_ROW_DOUBLE, 1);
    wait_slots(2);
    head_seen = 1'b0;
    head_bulk_slot = -1;
    head_im = im;
    head_om = om;
    head_id = tb_send_cell(im * N, om * N, 0, FAULT_NONE);
    wait_slots(4);
    for (int r = 0; r < 3; r++)
      for (int l = 0; l < N; l++) void'(tb_send_cell(im * N + l, om * N + l % (N - 1), 0, FAULT_NONE));
    value = 0;
    for (int t = 0; t < 100 && value != queued; t++) begin
      wait_slots(1);
      fx_rd(fr_addr(FR_IB_QUEUED_CELLS, im), value);
    end
    result.check(value == queued, $sformatf("IM %0d queued %0d cells, expected %0d before the release", im,
                                            value, queued));

    // release the xoff
    fx_wr(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);
    fx_wr(fr_addr(FR_OB_XOFF_OFF, 0), xoff_off);
    fx_wr(fr_addr(FR_OB_PORT_XOFF_ON, 0), port_xoff_on);
    ready_mode = 0;
    stalled_ports = '0;
    drain();

    // the head alone is gone, the first CM of the run idled and the others carried the rest
    want_tx_ecc_drops[im] = 1;
    result.check(!head_seen, $sformatf("the head cell %0d went on a link", head_id));
    result.check(head_bulk_slot >= 0 && head_bulk_cms == C'(cms_built() & ~32'h1), $sformatf(
                 "first bulk of IM %0d to OM %0d in slot %0d on CMs %b, expected %b", im, om, head_bulk_slot,
                 head_bulk_cms, C'(cms_built() & ~32'h1)));
    for (int k = 0; k < EVENT_KINDS; k++) events[k] = 0;
    events[EVENT_ECC_UNCORRECTABLE] = 1;
    fx_check_events(result, "uncorrectable head", EVENT_ECC_UNCORRECTABLE, UNIT_IM, im, -1, events, 1'b1);
    if (!head_seen && head_bulk_slot >= 0) cover_corner(CORNER_ECC_HEAD);
    head_id = -1;
    fx_close_gaps();
    drain();
    void'(tb_close_flows());
    result.check(tb_count(COUNT_LOST) == 1, $sformatf("%0d cells lost, expected the head only",
                                                      tb_count(COUNT_LOST)));
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- MULTICAST ROWS
  // A unit raises one uncorrectable-error pulse in every cycle with a dropped
  // copy, so a multicast row gives between one pulse and one per copy.
  task automatic fx_check_ecc_events(test_result result, string what, int unit, int module_index, int copies);
    int events[EVENT_KINDS];
    logic [31:0] value;
    fx_rd(fr_addr(FR_EVENTS, EVENT_ECC_UNCORRECTABLE), value);
    result.check(value >= 1 && value <= copies, $sformatf("%s: EVENTS[%0d] reads %0d, expected 1 to %0d", what,
                                                          EVENT_ECC_UNCORRECTABLE, value, copies));
    fx_no_events(events);
    events[EVENT_ECC_UNCORRECTABLE] = int'(value);
    fx_check_events(result, what, EVENT_ECC_UNCORRECTABLE, unit, module_index, -1, events, 1'b1);
  endtask

  function automatic int fx_copies_gone(int id, int lost_before);
    return tb_mc_count(MC_COPIES_LOST) - lost_before + popcount(tb_mc_pending(id, 0)) +
        popcount(tb_mc_pending(id, 1));
  endfunction

  // An uncorrectable row under a multicast cell, first in its IM and then in
  // one OM of its set, while the other IMs send unicast around it.
  task automatic test_fault_ecc_mcast(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int group = 21;
    int oms[3];
    int hit_om;
    int copies;
    int hit_copies;
    int cell_id;
    int lost_before;
    int delivered_before;
    int gone;
    int delivered;
    logic [63:0] map;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    wait_slots(MC_CLEAR_SLOTS);

    // two ports on each of two other OMs, one port of its own OM
    oms = '{(im + 1) % K, (im + 2) % K, im};
    map = '0;
    map[oms[0]*N] = 1'b1;
    map[oms[0]*N+N-1] = 1'b1;
    map[oms[1]*N+1] = 1'b1;
    map[oms[1]*N+2] = 1'b1;
    map[oms[2]*N+2] = 1'b1;
    copies = popcount(map[31:0]) + popcount(map[63:32]);
    tb_mc_set_map(group, int'(map[31:0]), int'(map[63:32]));
    fx_wr(fx_addr(FX_MC_LOW, group), tb_mc_map_word(group, 0));
    fx_wr(fx_addr(FX_MC_HIGH, group), tb_mc_map_word(group, 1));

    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p + 5) % P, 0, FAULT_NONE));
    drain();
    fx_start_checks();
    fx_calibrate_slot(result);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'hff);
    fx_clear_events();

    // IM row: no copy goes on a link, one drop per link of the set
    lost_before = tb_mc_count(MC_COPIES_LOST);
    delivered_before = tb_mc_count(MC_COPIES_DELIVERED);
    inject(result, INJ_IM_RAM, im, RAM_ROW_DOUBLE, 1);
    wait_slots(2);
    head_seen = 1'b0;
    head_bulk_slot = -1;
    head_im = im;
    head_om = oms[0];
    cell_id = tb_send_mcast(im * N, group, 0);
    head_id = cell_id;
    for (int i = 0; i < K; i++) if (i != im) fx_burst(i, oms[i%3], 3);
    wait_slots(8);
    void'(tb_send_mcast(im * N, group, 0));
    for (int l = 0; l < N; l++) void'(tb_send_cell(im * N + l, oms[l%3] * N + l, 0, FAULT_NONE));
    drain();
    gone = fx_copies_gone(cell_id, lost_before);
    delivered = tb_mc_count(MC_COPIES_DELIVERED) - delivered_before;
    $display("RESULT name=%s figure=im_row copies=%0d gone=%0d delivered=%0d", result.name, copies, gone,
             delivered);
    result.check(!head_seen, $sformatf("a copy of multicast cell %0d went on a link", cell_id));
    result.check(gone == copies && delivered == copies, $sformatf(
                 "IM row: %0d of %0d copies of the hit cell gone, %0d copies of the cell behind it delivered",
                 gone, copies, delivered));
    head_id = -1;
    want_tx_ecc_drops[im] = 3;
    fx_check_ecc_events(result, "multicast row in the IM", UNIT_IM, im, 3);

    // OM row: both copies in that OM are dropped at their reads, the others leave
    hit_om = oms[0];
    hit_copies = 2;
    lost_before = tb_mc_count(MC_COPIES_LOST);
    delivered_before = tb_mc_count(MC_COPIES_DELIVERED);
    inject(result, INJ_OM_RAM, hit_om, RAM_ROW_DOUBLE, 1);
    wait_slots(2);
    cell_id = tb_send_mcast(im * N, group, 0);
    for (int i = 0; i < K; i++) if (i != im) fx_burst(i, oms[1], 3);
    wait_slots(20);
    void'(tb_send_mcast(im * N, group, 0));
    for (int i = 0; i < K; i++) fx_burst(i, hit_om, 2);
    drain();
    gone = fx_copies_gone(cell_id, lost_before);
    delivered = tb_mc_count(MC_COPIES_DELIVERED) - delivered_before;
    $display("RESULT name=%s figure=om_row copies=%0d gone=%0d delivered=%0d", result.name, copies, gone,
             delivered);
    result.check(gone == hit_copies && delivered == 2 * copies - hit_copies, $sformatf(
                 "OM row: %0d copies of the hit cell gone, expected %0d, and %0d copies delivered, expected %0d",
                 gone, hit_copies, delivered, 2 * copies - hit_copies));
    want_ob_ecc_drops[hit_om] = hit_copies;
    fx_check_ecc_events(result, "multicast row in the OM", UNIT_OM, hit_om, hit_copies);

    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    // The scoreboard writes off a lost copy on each port of its map, and the
    // transfer stage counts one drop per link, so the IM row leaves copies less
    // links to account for. A copy dropped in the OM leaves no egress count.
    want_reason_losses = copies - 3;
    expected[DROP_LOST] = -(copies - 3) - hit_copies;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- INJECTION CLASSES
  int step_errors[LINKS];  // link errors, CRC or check fails and setup drops before the step
  int step_hits[LINKS];

  function automatic void fx_step_start();
    for (int l = RX_FIRST; l < LINKS; l++) begin
      step_errors[l] = rx_link_errors[l] + rx_crc_fails[l] + rx_setup_drops[l];
      step_hits[l] = hit_beats[l];
    end
  endfunction

  // Receiving links with an error since the step started
  function automatic int fx_step_links();
    int links = 0;
    for (int l = RX_FIRST; l < LINKS; l++)
      if (rx_link_errors[l] + rx_crc_fails[l] + rx_setup_drops[l] != step_errors[l]) links++;
    return links;
  endfunction

  function automatic void fx_no_events(output int events[EVENT_KINDS]);
    for (int k = 0; k < EVENT_KINDS; k++) events[k] = 0;
  endfunction

  // One hit on a link that carries a burst: it lands on that link alone, in
  // the chosen phase, and each receiver that sees an error raises one link event.
  task automatic fx_link_step(test_result result, inject_e kind, int a, int b, int phase, int bit_index,
                              int burst_im, int burst_om, int rounds = 4);
    int link;
    int unit;
    int module_index;
    int event_link;
    int other_hits = 0;
    int events[EVENT_KINDS];
    int failures = result.failures;
    case (kind)
      INJ_DIRECT: begin
        link = direct_rx_link(a, b);
        unit = UNIT_OM;
        module_index = b;
        event_link = a;
      end
      INJ_CM_IN: begin
        link = cm_in_link(b, a);
        unit = UNIT_CM;
        module_index = b;
        event_link = a;
      end
      default: begin
        link = cm_out_link(a, b);
        unit = UNIT_OM;
        module_index = b;
        event_link = K + a;
      end
    endcase
    fx_excused[link] = 1'b1;
    if (kind == INJ_CM_IN) fx_excuse_cm(b);
    if (rounds > 0) begin
      fx_burst(burst_im, burst_om, rounds);
      fx_wait_cell(kind == INJ_DIRECT ? a * K + b : link, 400);
    end
    fx_step_start();
    tb_inject_fields(0, phase, bit_index, 1);
    inject(result, kind, a, b, 1);
    wait_slots(40);
    for (int l = RX_FIRST; l < LINKS; l++) if (l != link) other_hits += hit_beats[l] - step_hits[l];
    result.check(hit_beats[link] - step_hits[link] == 1 && other_hits == 0 && hit_phase[link] == phase,
                 $sformatf("%s: %0d hits on %s in phase %0d and %0d elsewhere, expected one in phase %0d",
                           kind.name(), hit_beats[link] - step_hits[link], link_name(link), hit_phase[link],
                           other_hits, phase));
    $display("%s on %s: %0d cell hit so far, %0d receivers saw an error", kind.name(), link_name(link),
             hit_cells[link], fx_step_links());
    fx_no_events(events);
    events[EVENT_LINK] = fx_step_links();
    result.check(events[EVENT_LINK] > 0, $sformatf("%s: no receiver saw the hit on %s", kind.name(), link_name(link)));
    fx_check_events(result, kind.name(), EVENT_LINK, unit, module_index, event_link, events, 1'b1);
    if (result.failures == failures)
      cover_inject(COVER_LINK + (int'(kind) - int'(INJ_DIRECT)) * 4 + bit_index);
  endtask

  bit fx_message_seen;  // the last message step found its message

  // One control message of a kind between a pair, lost to its parity
  task automatic fx_message_step(test_result result, inject_e kind, int im, int om, int lane = 0, int limit = 400,
                                 bit hold = 1'b0);
    int message = int'(kind) - int'(INJ_REQUEST);
    bit at_om = kind == INJ_REQUEST || kind == INJ_ACCEPT;
    int events[EVENT_KINDS];
    int failures = result.failures;
    logic [31:0] waiting;
    logic [31:0] xoff_on;
    fx_step_start();
    if (hold) begin
      fx_rd(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);
      fx_wr(fr_addr(FR_OB_XOFF_ON, 0), 0);
      wait_slots(4);
    end
    tb_inject_fields(lane, 0, BIT_DATA_LOW, 1);
    inject(result, kind, im, om, 1);
    if (kind != INJ_XOFF) fx_burst(im, om, hold ? 8 : 4);
    if (hold) begin
      wait_slots(12);
      fx_wr(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);
    end
    waiting = 1;
    for (int t = 0; t < limit && waiting != 0; t++) begin
      wait_slots(1);
      fx_rd(fr_addr(FR_CN_INJECT_REMAINING, 0), waiting);
    end
    fx_message_seen = waiting == 0;
    result.check(waiting == 0, $sformatf("%s lane %0d: no message from IM %0d to OM %0d in %0d slots", kind.name(),
                                         lane, im, om, limit));
    wait_slots(20);
    result.check(fx_step_links() == 0, $sformatf("%s: %0d links saw errors", kind.name(), fx_step_links()));
    want_cn_injected[message]++;
    if (at_om) want_oa_parity[om]++;
    else want_ia_parity[im]++;
    fx_no_events(events);
    events[EVENT_MESSAGE] = 1;
    fx_check_events(result, $sformatf("%s lane %0d", kind.name(), lane), EVENT_MESSAGE, at_om ? UNIT_OM : UNIT_IM,
                    at_om ? om : im, -1, events, 1'b1);
    if (result.failures == failures) cover_inject(COVER_MESSAGE + message * 2 + lane);
  endtask

  // One RAM request into an IM or an OM that is writing a burst
  task automatic fx_ram_step(test_result result, inject_e kind, int module_index, int request);
    bit at_om = kind == INJ_OM_RAM;
    int kinds[3] = '{EVENT_ECC_CORRECTED, EVENT_ECC_UNCORRECTABLE, EVENT_FATAL};
    int events[EVENT_KINDS];
    string what;
    bit quiet = at_om && request == RAM_ROW_DOUBLE;
    int failures = result.failures;
    what = $sformatf("%s request %0d", kind.name(), request);

    // A sync marker takes an OM row like a cell, and losing it loses no cell,
    // so the double flip in an OM waits for a quiet fabric and lands on the burst.
    if (quiet) drain();
    fx_step_start();
    inject(result, kind, module_index, request, 1);
    wait_slots(2);
    if (at_om) fx_burst((module_index + 1) % K, module_index, 2);
    else fx_burst(module_index, (module_index + 1) % K, 2);
    wait_slots(40);
    if (quiet) start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    result.check(fx_step_links() == 0, $sformatf("%s: %0d links saw errors", what, fx_step_links()));
    if (request == RAM_ROW_SINGLE && at_om) want_ob_corrected[module_index]++;
    if (request == RAM_ROW_SINGLE && !at_om) want_tx_corrected[module_index]++;
    if (request == RAM_ROW_DOUBLE && at_om) want_ob_ecc_drops[module_index]++;
    if (request == RAM_ROW_DOUBLE && !at_om) want_tx_ecc_drops[module_index]++;
    if (request == RAM_POINTER && at_om) want_ob_parity[module_index]++;
    if (request == RAM_POINTER && !at_om) want_ib_parity[module_index]++;
    fx_no_events(events);
    events[kinds[request]] = 1;
    fx_check_events(result, what, kinds[request], at_om ? UNIT_OM : UNIT_IM, module_index, -1, events, 1'b1);
    if (result.failures == failures) cover_inject((at_om ? COVER_OM_RAM : COVER_IM_RAM) + request);
  endtask

  // A CM out of service failing or silent for a few slots: every link of it
  // shows errors and nothing is lost, because no cell is bound to it.
  task automatic fx_cm_step(test_result result, inject_e kind, int cm);
    int events[EVENT_KINDS];
    int failures = result.failures;
    logic [31:0] first;
    fx_excuse_cm(cm);
    fx_step_start();
    inject(result, kind, cm, 0, 1);
    wait_slots(2);
    inject(result, kind, cm, 0, 0);
    wait_slots(20);
    fx_rd(fr_addr(FR_FIRST_ERROR, 0), first);
    result.check(first[15] && int'(first[3:0]) == EVENT_LINK &&
                 ((int'(first[12:11]) == UNIT_CM && int'(first[10:8]) == cm) ||
                  (int'(first[12:11]) == UNIT_OM && int'(first[7:4]) == K + cm)), $sformatf(
                 "%s: FIRST_ERROR %08x is not a link error of CM %0d", kind.name(), first, cm));
    result.check(fx_step_links() == 2 * K, $sformatf("%s: %0d of the %0d links of CM %0d saw errors",
                                                     kind.name(), fx_step_links(), 2 * K, cm));
    fx_no_events(events);
    events[EVENT_LINK] = fx_step_links();
    fx_check_events(result, kind.name(), EVENT_LINK, int'(first[12:11]), int'(first[10:8]), -1, events, 1'b0);
    if (result.failures == failures) cover_inject(kind == INJ_CM_FAIL ? COVER_CM_FAIL : COVER_CM_SILENT);
  endtask

  // Every injection class once under traffic, each counted where it is detected
  task automatic test_fault_classes(test_result result);
    int expected[DROP_REASONS];
    int events[EVENT_KINDS];
    int failures;
    int cm = C - 1;
    logic [31:0] value;
    inject_e steps[$];
    int step_a[$];
    int step_b[$];
    int step_phase[$];
    int step_bit[$];
    int burst_im[$];
    int burst_om[$];
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b1, 1'b0);

    // The first cell of a flow at its egress port sets the stamp context
    // without a count, so a loss ahead of it leaves no gap. One cell of every
    // flow sets every context before the first injection.
    fx_close_gaps();
    drain();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(100);
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 0);
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'hff);
    fx_clear_events();

    // links: kind, a, b, phase, bit, then the burst that puts cells on the link
    steps = '{INJ_DIRECT, INJ_CM_IN, INJ_CM_OUT};
    step_a = '{1 % K, 2 % K, 0};
    step_b = '{2 % K, 0, 3 % K};
    step_phase = '{1, 2, 1};
    step_bit = '{BIT_DATA_LOW, BIT_DATA_LOW, BIT_DATA_HIGH};
    burst_im = '{1 % K, 2 % K, 0};
    burst_om = '{2 % K, 3 % K, 3 % K};
    foreach (steps[k])
      fx_link_step(result, steps[k], step_a[k], step_b[k], step_phase[k], step_bit[k], burst_im[k], burst_om[k]);

    // control messages on lane 0, between IM a and OM b
    steps = '{INJ_REQUEST, INJ_GRANT, INJ_ACCEPT, INJ_CONFIRM, INJ_XOFF};
    step_a = '{0, 1 % K, 2 % K, 3 % K, 0};
    step_b = '{1 % K, 2 % K, 3 % K, 0, 2 % K};
    foreach (steps[k]) fx_message_step(result, steps[k], step_a[k], step_b[k]);

    // buffer rows
    steps = '{INJ_OM_RAM, INJ_OM_RAM, INJ_IM_RAM, INJ_IM_RAM};
    step_a = '{1 % K, 2 % K, 3 % K, 0};
    step_b = '{RAM_ROW_SINGLE, RAM_ROW_DOUBLE, RAM_ROW_SINGLE, RAM_ROW_DOUBLE};
    foreach (steps[k]) fx_ram_step(result, steps[k], step_a[k], step_b[k]);

    // a CM out of service: an unsent setup, then failing and silent links
    set_cm_mask(cms_built() & ~(32'h1 << cm));
    wait_slots(8);
    fx_step_start();
    tb_inject_fields(0, 3, BIT_DATA_LOW, 1);
    inject(result, INJ_SETUP, 1 % K, cm, 1);
    wait_slots(20);
    result.check(fx_step_links() == 0, $sformatf("INJ_SETUP: %0d links saw errors", fx_step_links()));
    fx_no_events(events);
    events[EVENT_MESSAGE] = 1;
    failures = result.failures;
    fx_check_events(result, "INJ_SETUP", EVENT_MESSAGE, UNIT_CM, cm, -1, events, 1'b1);
    if (result.failures == failures) cover_inject(COVER_SETUP);
    steps = '{INJ_CM_FAIL, INJ_CM_SILENT};
    foreach (steps[k]) fx_cm_step(result, steps[k], cm);
    set_cm_mask(cms_built());

    // counts of every part so far
    fx_close_gaps();
    drain();
    fx_reconcile(result);
    fx_release_excused();
    begin
      void'(tb_close_flows());
      expected[DROP_LOST] = tb_count(COUNT_LOST);
      reconcile_drops(result, expected);
      check_link_counts(result);
      check_unit_counters(result);
    end

    // pointer parity freezes a buffer until the fabric reset
    fx_clear_wants();
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    fx_start_checks();
    steps = '{INJ_OM_RAM, INJ_IM_RAM};
    step_a = '{1 % K, 2 % K};
    foreach (steps[k]) fx_ram_step(result, steps[k], step_a[k], RAM_POINTER);
    fx_rd(fr_addr(FR_OB_XOFF, 1 % K), value);
    result.check(value[8], $sformatf("OM %0d not frozen after a pointer parity error, OB_XOFF %08x", 1 % K,
                                     value));
    want_reg(FR_OB_PARITY_ERRORS, 1 % K, 1, $sformatf("OM %0d PARITY_ERRORS", 1 % K));
    fx_rd(fr_addr(FR_IB_STATUS, 2 % K), value);
    result.check(value[0], $sformatf("IM %0d not frozen after a pointer parity error, STATUS %08x", 2 % K,
                                     value));
    want_reg(FR_IB_PARITY_ERRORS, 2 % K, 1, $sformatf("IM %0d PARITY_ERRORS", 2 % K));
    want_reg(FR_INJ_DONE, 0, 2, "INJ_DONE after the pointer requests");
    fx_run_wants(result);
    fx_checking = 1'b0;

    // a clean run after the reset
    traffic_on = 1'b0;
    assert_reset();
    drop_sources();
    tb_restart();
    clear_link_counts();
    repeat (12) @(posedge clk);
    release_reset();
    fx_clear_wants();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(50);
    fx_start_checks();
    wait_slots(scaled(1000));
    fx_close_gaps();
    drain();
    void'(tb_close_flows());
    irq_enabled = 1'b0;
    no_drops(expected);
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- CONTROL MESSAGES ON BOTH LANES
  // Confirms the OMs sent and commits the IMs made, read with the fabric quiet
  task automatic fx_match_counts(output int confirms, output int lane0, output int lane1);
    logic [31:0] value;
    confirms = 0;
    lane0 = 0;
    lane1 = 0;
    for (int m = 0; m < K; m++) begin
      fx_rd(24'(tb_reg(REG_OA_CONFIRMS, m)), value);
      confirms += int'(value);
      fx_rd(24'(tb_reg(REG_IA_LANE0_MATCHES, m)), value);
      lane0 += int'(value);
      fx_rd(24'(tb_reg(REG_IA_LANE1_MATCHES, m)), value);
      lane1 += int'(value);
    end
  endtask

  // Every message kind lost once on each lane in use, under uniform load,
  // with +mode and +iters. A lost message leaves no half match: every
  // confirm an OM sent is committed by its IM unless the confirm itself was
  // lost, no CM sees two cells for one output, and no cell is lost.
  task automatic test_fault_messages(test_result result);
    int expected[DROP_REASONS];
    inject_e kinds[MESSAGE_KINDS] = '{INJ_REQUEST, INJ_GRANT, INJ_ACCEPT, INJ_CONFIRM, INJ_XOFF};
    bit eager;
    bit two_iter;
    int lanes;
    int lost_confirms = 0;
    int confirms_before;
    int lane0_before;
    int lane1_before;
    int bulks_before;
    int confirms;
    int lane0;
    int lane1;
    int im;
    int om;
    int failures;
    logic [31:0] value;
    logic [31:0] waiting;
    no_drops(expected);
    fx_clear_wants();
    mode_from_args(eager, two_iter);
    set_ctrl(eager, two_iter);
    lanes = two_iter ? 2 : 1;
    fx_close_gaps();
    drain();
    fx_match_counts(confirms_before, lane0_before, lane1_before);
    bulks_before = bulks_seen;
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.5);
    wait_slots(100);
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'hff);
    fx_clear_events();

    // Each kind on each lane, on a different pair each time. Iteration 2
    // needs pairs left unmatched by iteration 1, so lane 1 runs at a higher
    // load. In threshold mode with two iterations, lane 1 reserves first and a
    // pair that a steady burst keeps at y cells is served by lane 1 alone, so
    // the burst for a lane 0 message is held behind xoff and released at once.
    for (int lane = 0; lane < lanes; lane++) begin
      if (lane == 1) start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
      for (int k = 0; k < MESSAGE_KINDS; k++) begin
        im = (k + 2 * lane) % K;
        om = (k + lane + 1) % K;
        fx_message_step(result, kinds[k], im, om, lane, lane == 0 ? 1000 : 2000,
                        lane == 0 && two_iter && !eager && kinds[k] != INJ_XOFF);
        if (kinds[k] == INJ_CONFIRM && fx_message_seen) lost_confirms++;
      end
    end

    // With one iteration lane 1 carries nothing, so a lane 1 hit waits armed
    // until two iterations are enabled.
    if (!two_iter) begin
      im = 1 % K;
      om = 2 % K;
      tb_inject_fields(1, 0, BIT_DATA_LOW, 1);
      fx_step_start();
      inject(result, INJ_REQUEST, im, om, 1);
      fx_burst(im, om, 4);
      wait_slots(100);
      fx_rd(fr_addr(FR_CN_INJECT_REMAINING, 0), waiting);
      fx_rd(fr_addr(FR_CN_INJECTED, 0), value);
      result.check(waiting != 0 && int'(value) == want_cn_injected[0], $sformatf(
                   "lane 1 request with one iteration: INJECT_REMAINING %0d, INJECTED[0] %0d, expected 1 and %0d",
                   waiting, value, want_cn_injected[0]));
      fx_rd(24'(tb_reg(REG_IA_LANE1_MATCHES, im)), value);
      result.check(value == 0, $sformatf("IM %0d made %0d lane 1 commits with one iteration", im, value));
      failures = result.failures;
      set_ctrl(eager, 1'b1);

      // The first burst has left by now, and in threshold mode at full size the
      // background load rarely fills the pair to y, so the pair gets a second one.
      wait_slots(2);
      fx_burst(im, om, 4);
      for (int t = 0; t < 2000 && waiting != 0; t++) begin
        wait_slots(1);
        fx_rd(fr_addr(FR_CN_INJECT_REMAINING, 0), waiting);
      end
      result.check(waiting == 0, $sformatf("lane 1 request from IM %0d to OM %0d not seen with two iterations", im,
                                           om));
      wait_slots(20);
      want_cn_injected[0]++;
      want_oa_parity[om]++;
      begin
        int events[EVENT_KINDS];
        fx_no_events(events);
        events[EVENT_MESSAGE] = 1;
        fx_check_events(result, "armed lane 1 request", EVENT_MESSAGE, UNIT_OM, om, -1, events, 1'b1);
      end
      if (result.failures == failures) cover_inject(COVER_MESSAGE + 1);
      set_ctrl(eager, 1'b0);

      // xoff has no lane, so a hit with the lane field set lands at once
      wait_slots(20);
      fx_message_step(result, INJ_XOFF, 3 % K, 0, 1);
    end

    // no half match
    fx_close_gaps();
    drain();
    fx_match_counts(confirms, lane0, lane1);
    confirms -= confirms_before;
    lane0 -= lane0_before;
    lane1 -= lane1_before;
    $display("RESULT name=%s %s figure=messages confirms=%0d lane0_commits=%0d lane1_commits=%0d lost_confirms=%0d",
             result.name, mode_fields(), confirms, lane0, lane1, lost_confirms);
    result.check(confirms == lane0 + lane1 + lost_confirms, $sformatf(
                 "OMs sent %0d confirms, IMs committed %0d on lane 0 and %0d on lane 1, %0d confirms were lost",
                 confirms, lane0, lane1, lost_confirms));
    result.check(bulks_seen - bulks_before <= lane0 + lane1, $sformatf("links carried %0d bulks for %0d commits",
                                                                       bulks_seen - bulks_before, lane0 + lane1));
    if (two_iter) result.check(lane1 > 0, "no lane 1 commit with two iterations");
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- LINK HITS BY BIT
  // Each link kind hit once on each bit the injector offers, under light load
  task automatic test_fault_link_bits(test_result result);
    int expected[DROP_REASONS];
    inject_e kinds[3] = '{INJ_DIRECT, INJ_CM_IN, INJ_CM_OUT};
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    fx_close_gaps();
    drain();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
    wait_slots(100);
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 0);
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'hff);
    fx_clear_events();
    // A kind flip inside a cell breaks the cell for the link monitors, whose
    // cell counts feed the end checks, so the kind bit is hit on a quiet fabric.
    for (int k = 0; k < 3; k++)
      for (int b = 0; b < 4; b++) begin
        int a = (k + b) % K;
        int other = (k + b + 1) % K;
        int phase = (k + b) % 4;
        int rounds = b == 2 ? 0 : 4;
        if (b == 2) drain(60);
        case (kinds[k])
          INJ_DIRECT: fx_link_step(result, kinds[k], a, other, phase, b, a, other, rounds);
          INJ_CM_IN: fx_link_step(result, kinds[k], a, b % C, phase, b, a, other, rounds);
          default: fx_link_step(result, kinds[k], b % C, other, phase, b, a, other, rounds);
        endcase
        if (b == 2) start_traffic(PATTERN_UNIFORM, 1'b0, 0.3);
      end
    fx_close_gaps();
    drain();
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- AGE MARKER
  localparam int AGE_SLOTS = 1024;

  // Cells of one IM toward one OM in the first slot that carries them on a CM
  int age_im = -1;
  int age_om = -1;
  int age_slot;
  int age_ids[C];  // cell id on each CM, -1 none

  always @(posedge clk) begin
    if (fx_checking && !in_reset && link_phase >= 0 && age_im >= 0 && age_slot < 0 && dut_phase(cycle) == 0) begin
      automatic bit any = 1'b0;
      for (int c = 0; c < C; c++) begin
        rsf_link_beat_t b;
        rsf_tag_t tag;
        b = fx_im_cm_tx[c*K+age_im];
        tag = rsf_tag_t'(b.side);
        age_ids[c] = -1;
        if (b.kind == LINK_CELL && int'(tag.dest_om) == age_om) begin
          age_ids[c] = int'(b.data[159:128]);
          any = 1'b1;
        end
      end
      if (any) age_slot = dut_slot(cycle);
    end
  end

  // Cells of one flow held behind xoff and released together, so the fill
  // sends the first on the direct link and one match sends the rest on the
  // CMs in one slot. Returns the release slot and the CM of the last cell.
  task automatic fx_age_release(test_result result, int src, int dest, int release_first, logic [31:0] xoff_on,
                                int inject_offset, output int release_slot, output int last_cm);
    int im = src / N;
    int last_id = -1;
    int slot;
    logic [31:0] value;
    fx_wr(fr_addr(FR_OB_XOFF_ON, 0), 0);
    wait_slots(8);
    for (int k = 0; k < 1 + C; k++) last_id = tb_send_cell(src, dest, 0, FAULT_NONE);
    value = 0;
    for (int t = 0; t < 100 && value != 1 + C; t++) begin
      wait_slots(1);
      fx_rd(fr_addr(FR_IB_QUEUED_CELLS, im), value);
    end
    result.check(value == 1 + C, $sformatf("IM %0d queued %0d cells behind xoff, expected %0d", im, value, 1 + C));
    age_im = im;
    age_om = dest / N;
    age_slot = -1;
    fx_write_in_slot(fr_addr(FR_OB_XOFF_ON, 0), xoff_on, dut_slot(cycle) + release_first, release_slot);
    if (inject_offset > 0) begin
      fx_write_in_slot(fr_addr(FR_INJ_COUNT, 0), 1, release_slot + inject_offset - 1, slot);
      result.check(slot_after(slot, release_slot) == inject_offset - 1, $sformatf(
                   "INJ_COUNT written in slot %0d, release in slot %0d", slot, release_slot));
      inject_slots_expected++;
    end
    for (int t = 0; t < 64 && age_slot < 0; t++) wait_slots(1);
    wait_slots(8);
    last_cm = -1;
    for (int c = 0; c < C; c++) if (age_ids[c] == last_id) last_cm = c;
    result.check(age_slot >= 0 && last_cm >= 0, $sformatf(
                 "the last cell %0d of the flow did not cross a CM in the first bulk (slot %0d)", last_id, age_slot));
    age_im = -1;
  endtask

  // The last cell of a flow is lost to one CRC error on a CM that stays in
  // service. Nothing follows it, so only an age marker on the direct link
  // lets the egress count the loss, one to two age periods later.
  task automatic test_fault_age_marker(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int om = (im + 1) % K;
    int src = im * N;
    int probe_dest = om * N;
    int dest = om * N + 1 % N;
    int release_slot;
    int offset;
    int last_cm;
    int hit_cm;
    int addr;
    int data;
    int link;
    int hits_before;
    int lost_slot = -1;
    int markers_before;
    int elapsed;
    logic [31:0] xoff_on;
    logic [31:0] value;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);

    // A lone direct cell teaches the link monitor the slot phase, so the
    // marker model sees the CM cells of the first bulk that follows.
    void'(tb_send_cell(0, 0, 0, FAULT_NONE));
    drain();
    fx_close_gaps();
    drain();
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_rd(fr_addr(FR_ERR_THRESHOLD, 0), value);
    result.check(value[7:0] > 1, $sformatf("ERR_THRESHOLD %0d: one error would trip the CM", value[7:0]));
    fx_rd(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);

    // a probe release on another flow gives the slot of the bulk and its last CM
    fx_age_release(result, src, probe_dest, 2, xoff_on, 0, release_slot, last_cm);
    offset = slot_after(age_slot, release_slot);
    result.check(offset >= 2 && offset < 32, $sformatf("bulk %0d slots after the release", offset));
    wait_slots(40);

    // the same release with one hit on beat 1 of the last cell
    link = cm_in_link(last_cm < 0 ? 0 : last_cm, im);
    fx_excuse_cm(last_cm < 0 ? 0 : last_cm);
    hits_before = hit_cells[link];
    tb_inject_fields(0, 1, BIT_DATA_LOW, 1);
    for (int step = 0; step < 2; step++) begin
      addr = tb_inject_addr(int'(INJ_CM_IN), im, last_cm < 0 ? 0 : last_cm, 1, step, data);
      fx_wr(24'(addr), 32'(data));
    end
    markers_before = markers_sent[im];
    fx_age_release(result, src, dest, 2, xoff_on, offset, release_slot, hit_cm);
    result.check(hit_cm == last_cm && hit_cells[link] == hits_before + 1, $sformatf(
                 "last cell on CM %0d, %0d cells hit on %s, expected CM %0d and one hit", hit_cm,
                 hit_cells[link] - hits_before, link_name(link), last_cm));

    // the egress counts the gap only when the age marker arrives
    for (int t = 0; t < 2 * AGE_SLOTS + 64 && lost_slot < 0; t += 16) begin
      wait_slots(16);
      fx_rd(fr_addr(FR_EG_LOST, dest), value);
      if (value != 0) lost_slot = dut_slot(cycle);
    end
    elapsed = lost_slot < 0 ? -1 : slot_after(lost_slot, age_slot);
    $display("RESULT name=%s figure=age_marker loss_slot=%0d counted_slot=%0d elapsed=%0d markers=%0d", result.name,
             age_slot, lost_slot, elapsed, markers_sent[im] - markers_before);
    result.check(lost_slot >= 0, $sformatf("egress %0d counted no loss %0d slots after the last cell was lost", dest,
                                           2 * AGE_SLOTS + 64));
    result.check(lost_slot < 0 || elapsed >= AGE_SLOTS - 16, $sformatf(
                 "egress %0d counted the loss %0d slots after it, before a whole age period", dest, elapsed));
    fx_rd(fr_addr(FR_EG_LOST, dest), value);
    result.check(value == 1, $sformatf("egress %0d LOST reads %0d, expected 1", dest, value));
    result.check(markers_sent[im] > markers_before, $sformatf("IM %0d sent no sync marker", im));
    fx_rd(fr_addr(FR_CM_ACTIVE, 0), value);
    result.check(last_cm < 0 || value[last_cm], $sformatf("CM %0d left service, CM_ACTIVE %08x", last_cm, value));
    fx_rd(fr_addr(FR_CM_TRIPPED, 0), value);
    result.check(value == 0, $sformatf("CM_TRIPPED reads %08x after one error", value));
    fx_wr(fr_addr(FR_OB_XOFF_ON, 0), xoff_on);
    drain();
    void'(tb_close_flows());
    result.check(tb_count(COUNT_LOST) == 1, $sformatf("%0d cells lost, expected the last cell of the flow",
                                                      tb_count(COUNT_LOST)));
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- MODULE RESTART
  localparam int IRQ_RESTART_DONE = 7;

  // Slots in which the ports and links of a restarting module moved
  int watch_im = -1;
  int watch_om = -1;
  int watch_cm = -1;
  int im_ready_slots[$];  // a port of the IM raised tready
  int im_taken_slots[$];  // a port of the IM took a beat
  int im_link_slots[$];  // the IM sent a cell beat
  int om_valid_slots[$];  // a port of the OM raised tvalid
  int om_link_slots[$];  // a link into the OM carried a cell beat
  int om_intake_slots[$];  // a unicast cell toward the OM completed at ingress
  int cm_in_slots[$];  // a cell beat entered the CM
  int cm_out_slots[$];  // a cell beat left the CM
  int in_beat[P];
  logic [9:0] in_dest[P];
  bit in_mcast[P];

  function automatic void push_slot(ref int slots[$], input int slot);
    if (slots.size() == 0 || slots[$] != slot) slots.push_back(slot);
  endfunction

  always @(posedge clk) begin
    if (in_reset || !started) begin
      for (int p = 0; p < P; p++) in_beat[p] = 0;
    end else if (link_phase >= 0) begin
      int slot;
      slot = dut_slot(cycle);
      for (int p = 0; p < P; p++)
        if (s_tvalid[p] && s_tready[p]) begin
          if (in_beat[p] == 0) begin
            in_dest[p] = s_tdata[p][17:8];
            in_mcast[p] = s_tdata[p][4];
          end
          if (s_tlast[p]) begin
            if (!in_mcast[p] && int'(in_dest[p]) / N == watch_om) om_intake_slots.push_back(slot);
            in_beat[p] = 0;
          end else begin
            in_beat[p]++;
          end
        end
      if (watch_im >= 0) begin
        for (int l = 0; l < N; l++) begin
          if (s_tready[watch_im*N+l]) push_slot(im_ready_slots, slot);
          if (s_tready[watch_im*N+l] && s_tvalid[watch_im*N+l]) push_slot(im_taken_slots, slot);
        end
        for (int j = 0; j < K; j++) if (link_beat[watch_im*K+j].kind == LINK_CELL) push_slot(im_link_slots, slot);
        for (int c = 0; c < C; c++) if (fx_im_cm_tx[c*K+watch_im].kind == LINK_CELL) push_slot(im_link_slots, slot);
      end
      if (watch_om >= 0) begin
        for (int l = 0; l < N; l++) if (m_tvalid[watch_om*N+l]) push_slot(om_valid_slots, slot);
        for (int i = 0; i < K; i++)
          if (link_beat[direct_rx_link(i, watch_om)].kind == LINK_CELL) push_slot(om_link_slots, slot);
        for (int c = 0; c < C; c++)
          if (link_beat[cm_out_link(c, watch_om)].kind == LINK_CELL) push_slot(om_link_slots, slot);
      end
      if (watch_cm >= 0)
        for (int k = 0; k < K; k++) begin
          if (link_beat[cm_in_link(watch_cm, k)].kind == LINK_CELL) push_slot(cm_in_slots, slot);
          if (link_beat[cm_out_link(watch_cm, k)].kind == LINK_CELL) push_slot(cm_out_slots, slot);
        end
    end
  end

  function automatic int slots_within(int slots[$], int first, int last);
    int count = 0;
    foreach (slots[k]) if (slot_after(slots[k], first) >= 0 && slot_after(last, slots[k]) >= 0) count++;
    return count;
  endfunction

  function automatic int last_slot_before(int slots[$], int limit);
    int last = -1;
    foreach (slots[k]) if (slot_after(limit, slots[k]) > 0) last = slots[k];
    return last;
  endfunction

  function automatic int first_slot_from(int slots[$], int first);
    foreach (slots[k]) if (slot_after(slots[k], first) >= 0) return slots[k];
    return -1;
  endfunction

  task automatic fx_wait_slot(int slot);
    @(negedge clk);
    while (slot_after(slot, dut_slot(cycle)) > 0) @(negedge clk);
  endtask

  // Reads that start in phase 0 of consecutive slots from the slot given.
  // A read that takes longer moves the next one to the following slot, and
  // every read keeps the slot it started in.
  task automatic fx_read_slots(logic [23:0] addrs[$], int first, ref logic [31:0] values[$], ref bit errors[$],
                               ref int slots[$]);
    logic [31:0] value;
    bit error;
    int slot;
    values.delete();
    errors.delete();
    slots.delete();
    fx_align(first);
    foreach (addrs[k]) begin
      fx_read_here(addrs[k], value, error, slot);
      values.push_back(value);
      errors.push_back(error);
      slots.push_back(slot);
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // To the falling edge in phase 0 of a slot, or of the next slot once it has passed
  task automatic fx_align(int slot);
    if (dut_phase(cycle) == 0 && dut_slot(cycle) == (slot & 32'hffff)) return;
    @(negedge clk);
    while (slot_after(slot, dut_slot(cycle)) > 0 || dut_phase(cycle) != 0) @(negedge clk);
  endtask

  // One read from the falling edge in phase 0 where it is called. It returns
  // at the next falling edge in phase 0, with psel still high when that is
  // the cycle after the access, so a following read starts there.
  task automatic fx_read_here(logic [23:0] addr, output logic [31:0] value, output bit error, output int slot);
    int waited = 0;
    slot = dut_slot(cycle);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = addr;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 64) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    value = prdata;
    error = pslverr || !pready;
    @(negedge clk);
    penable = 1'b0;
    while (dut_phase(cycle) != 0) begin
      psel = 1'b0;
      @(negedge clk);
    end
  endtask

  // Reads like fx_read_slots from the next slot, until one reads a bit of
  // bit_mask as 1 or the list ends
  task automatic fx_read_until(logic [23:0] addrs[$], logic [31:0] bit_mask, ref logic [31:0] values[$],
                               ref bit errors[$], ref int slots[$]);
    logic [31:0] value;
    bit error;
    int slot;
    values.delete();
    errors.delete();
    slots.delete();
    fx_align(dut_slot(cycle) + 1);
    foreach (addrs[k]) begin
      fx_read_here(addrs[k], value, error, slot);
      values.push_back(value);
      errors.push_back(error);
      slots.push_back(slot);
      if (!error && (value & bit_mask) != 0) break;
    end
    psel = 1'b0;
    penable = 1'b0;
  endtask

  // A write that starts in phase 0 of slot first, or of the next slot once
  // that has passed, so that the register block takes it in the slot
  // returned. The fault manager's restart steps count from that slot.
  task automatic fx_write_in_slot(logic [23:0] addr, logic [31:0] data, int first, output int slot);
    int waited = 0;
    fx_align(first);
    slot = dut_slot(cycle);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 16) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    if (!pready || pslverr) monitor_error($sformatf("APB write to %06x failed", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // The first slot in which a bit of a fault-manager register reads as wanted
  task automatic fx_slot_of_bit(logic [23:0] addr, logic [31:0] bit_mask, bit wanted, int limit, output int slot);
    bit values[$];
    int value_slots[$];
    slot = -1;
    for (int t = 0; t < limit && slot < 0; t += 16) begin
      fx_read_each_slot(addr, bit_mask, 16, values, value_slots);
      foreach (values[k]) if (slot < 0 && values[k] == wanted) slot = value_slots[k];
    end
  endtask

  // Cell counters of every port and IM against the scoreboard, from the base
  // each had when its own reset or a no-path drop left it behind.
  task automatic fx_check_unit_counters(test_result result);
    logic [31:0] value;
    logic [31:0] queued;
    for (int p = 0; p < P; p++) begin
      fx_rd(fr_addr(FR_IN_CELLS, p), value);
      result.check(value == tb_port_in(p) - in_base[p], $sformatf(
                   "ingress %0d CELLS reads %0d, expected %0d", p, value, tb_port_in(p) - in_base[p]));
      fx_rd(24'(tb_reg(REG_EGRESS_CELLS, p)), value);
      result.check(value == tb_port_out(p) - out_base[p], $sformatf(
                   "egress %0d CELLS reads %0d, monitor saw %0d", p, value, tb_port_out(p) - out_base[p]));
    end
    for (int i = 0; i < K; i++) begin
      int direct = -direct_base[i];
      int central = -central_base[i];
      for (int j = 0; j < K; j++) direct += link_cells[i*K+j];
      for (int c = 0; c < C; c++) central += link_cells[CM_IN_FIRST+c*K+i];
      fx_rd(24'(tb_reg(REG_TX_DIRECT_CELLS, i)), value);
      result.check(value == direct, $sformatf("IM %0d DIRECT_CELLS reads %0d, links carried %0d", i, value,
                                              direct));
      fx_rd(24'(tb_reg(REG_TX_CM_CELLS, i)), value);
      result.check(value == central, $sformatf("IM %0d CM_CELLS reads %0d, links carried %0d", i, value,
                                               central));
      fx_rd(24'(tb_reg(REG_TX_DIRECT_CELLS, i) + TX_SYNC_MARKERS_OFFSET), value);
      result.check(value == markers_sent[i] - marker_base[i], $sformatf(
                   "IM %0d SYNC_MARKERS reads %0d, links carried %0d", i, value, markers_sent[i] - marker_base[i]));
      fx_rd(24'(tb_reg(REG_IB_FREE_ROWS, i)), value);
      fx_rd(24'(tb_reg(REG_IB_QUEUED_CELLS, i)), queued);
      result.check(value == CFG.ib_cells && queued == 0, $sformatf(
                   "IM %0d buffer after drain: %0d free rows, %0d queued", i, value, queued));
    end
  endtask

  // The end of finish, with the unit counters taken from their bases
  task automatic fx_finish(test_result result, int expected[DROP_REASONS]);
    void'(tb_close_flows());
    result.check(tb_count(COUNT_ACCEPTED) > 0, "no cell was accepted");
    expected[DROP_LOST] += tb_count(COUNT_LOST);
    reconcile_drops(result, expected);
    check_link_counts(result);
    fx_check_unit_counters(result);
    result.check(tb_errors() == 0, $sformatf("%0d scoreboard errors", tb_errors()));
    result.check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    result.check(marker_errors == 0, $sformatf("%0d sync markers broke the pending-flow rule", marker_errors));
    $display("RESULT name=%s figure=sync_markers markers=%0d slots=%0d", result.name, markers_total(), slot_now());
    $display("cells: generated %0d, accepted %0d, delivered %0d, lost %0d", tb_count(COUNT_GENERATED),
             tb_count(COUNT_ACCEPTED), tb_count(COUNT_DELIVERED), tb_count(COUNT_LOST));
    if (result.failures == 0) $display("TEST PASSED %s", result.name);
    else $display("TEST FAILED: %s, %0d checks failed", result.name, result.failures);
  endtask

  // CM restarts under uniform 0.9, the second time with a mask write and a
  // second restart write while it runs. Nothing is lost.
  task automatic test_fault_cm_restart(test_result result);
    int expected[DROP_REASONS];
    int cm = C - 1;
    int out;
    int forwarded_base = 0;
    logic [31:0] value;
    logic [23:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    int slots[$];
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    fx_start_checks();
    fx_calibrate_slot(result);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    watch_cm = cm;

    for (int round = 0; round < 2; round++) begin
      int busy;
      cm_in_slots.delete();
      cm_out_slots.delete();
      fx_write_in_slot(fr_addr(FR_RESTART_CM, 0), 32'h1 << cm, dut_slot(cycle) + 1, out);
      out = (out + 1) & 32'hffff;

      // out of service, not yet in reset
      addrs.delete();
      if (round == 0) begin
        addrs.push_back(fr_addr(FR_CM_ACTIVE, 0));
        addrs.push_back(fr_addr(FR_RESTART_CM, 0));
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        fx_read_slots(addrs, out, values, errors, slots);
        result.check(!errors[0] && !values[0][cm] && slots[0] == out, $sformatf(
                     "CM_ACTIVE %02x in slot %0d, CM %0d out of service from slot %0d", values[0][7:0], slots[0],
                     cm, out));
        result.check(!errors[1] && values[1][cm], $sformatf("RESTART_CM %02x in slot %0d while CM %0d restarts",
                                                            values[1][7:0], slots[1], cm));
      end else begin
        fx_wr(fr_addr(FR_CM_MASK, 0), cms_built());
        fx_wr(fr_addr(FR_RESTART_CM, 0), 32'h1 << cm);
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        fx_read_slots(addrs, out + 3, values, errors, slots);
      end
      foreach (slots[k])
        if (addrs[k] == fr_addr(FR_MODULE_RESET, 0))
          result.check(!errors[k] && !values[k][cm] && slot_after(slots[k], out) < 4, $sformatf(
                       "round %0d: MODULE_RESET %08x in slot %0d, CM %0d reset from slot %0d", round, values[k],
                       slots[k], cm, out + 4));

      // in reset, then the first cycle after it
      addrs.delete();
      addrs.push_back(fr_addr(FR_CM_FORWARDED, cm));
      fx_read_slots(addrs, out + 4, values, errors, slots);
      result.check(errors[0] && slots[0] == ((out + 4) & 32'hffff), $sformatf(
                   "round %0d: CM %0d read in slot %0d, in reset from slot %0d: pslverr %0d", round, cm, slots[0],
                   out + 4, errors[0]));
      forwarded_base = cm_in_cells(cm);
      addrs.delete();
      addrs.push_back(fr_addr(FR_CM_FORWARDED, cm));
      addrs.push_back(fr_addr(FR_CM_ACTIVE, 0));
      addrs.push_back(fr_addr(FR_RESTART_CM, 0));
      addrs.push_back(fr_addr(FR_CM_MASK, 0));
      fx_read_slots(addrs, out + 6, values, errors, slots);
      result.check(!errors[0] && values[0] == 0 && slots[0] == ((out + 6) & 32'hffff), $sformatf(
                   "round %0d: CM %0d read in slot %0d, released in slot %0d: pslverr %0d, CELLS_FORWARDED %0d",
                   round, cm, slots[0], out + 6, errors[0], values[0]));
      result.check(!errors[1] && values[1][cm] && slots[1] == ((out + 7) & 32'hffff), $sformatf(
                   "round %0d: CM_ACTIVE %02x in slot %0d, back in service from slot %0d", round, values[1][7:0],
                   slots[1], out + 7));
      result.check(!errors[2] && !values[2][cm], $sformatf("round %0d: RESTART_CM %02x after the restart", round,
                                                           values[2][7:0]));
      result.check(!errors[3] && values[3] == cms_built(), $sformatf("round %0d: CM_MASK %02x after the restart",
                                                                     round, values[3][7:0]));
      fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
      result.check(value[IRQ_RESTART_DONE] && irq, $sformatf("round %0d: IRQ_STATUS %02x, irq_o %0d", round,
                                                             value[7:0], irq));
      fx_wr(fr_addr(FR_IRQ_STATUS, 0), value);

      // the CM carried what was bound to it before, then nothing until it was back
      wait_slots(40);
      busy = slots_within(cm_in_slots, out + 3, out + 9);
      result.check(busy == 0, $sformatf("round %0d: CM %0d took cells in %0d slots from slot %0d to %0d", round,
                                        cm, busy, out + 3, out + 9));
      busy = slots_within(cm_out_slots, out + 4, out + 9);
      result.check(busy == 0, $sformatf("round %0d: CM %0d sent cells in %0d slots from slot %0d to %0d", round,
                                        cm, busy, out + 4, out + 9));
      result.check(slots_within(cm_in_slots, out + 10, out + 40) > 0, $sformatf(
                   "round %0d: CM %0d took no cell in the 30 slots after its return", round, cm));
      $display("RESULT name=%s figure=cm_restart round=%0d out_of_service=%0d last_cell_in=%0d first_cell_back=%0d",
               result.name, round, out, last_slot_before(cm_in_slots, out + 3), first_slot_from(cm_in_slots, out + 3));
      wait_slots(scaled(500));
    end
    watch_cm = -1;

    fx_close_gaps();
    drain();
    for (int c = 0; c < C; c++)
      want_reg(FR_CM_FORWARDED, c, cm_in_cells(c) - (c == cm ? forwarded_base : 0), $sformatf(
               "CM %0d CELLS_FORWARDED", c));
    fx_run_wants(result);
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- Y FROM RESTARTS
  // Bulks per IM and slot against the CMs in service at the read plan (slot
  // T-3) and the y that the threshold requests of slot T-5 used.
  bit fx_y_watch = 1'b0;
  int restart_from[C];  // first slot out of service of the last restart of each CM, -1 none
  int y_errors;
  int y_steady[8];  // bulks with the same y at the request and the read plan
  int y_exact[8];  // of those, bulks of exactly y cells

  function automatic bit cm_serving(int c, int slot);
    return restart_from[c] < 0 || slot_after(slot, restart_from[c]) < 0 || slot_after(slot, restart_from[c]) > 6;
  endfunction

  function automatic int cms_serving(int slot);
    int y = 0;
    for (int c = 0; c < C; c++) y += int'(cm_serving(c, slot));
    return y;
  endfunction

  always @(posedge clk) begin
    if (fx_y_watch && !in_reset && link_phase >= 0 && int'(cycle[1:0]) == link_phase) begin
      automatic int slot = dut_slot(cycle);
      automatic int plan_y = cms_serving(slot - 3);
      automatic int request_y = cms_serving(slot - 5);
      for (int i = 0; i < K; i++) begin
        automatic int cells = 0;
        for (int c = 0; c < C; c++)
          if (fx_im_cm_tx[c*K+i].kind == LINK_CELL) begin
            cells++;
            if (!cm_serving(c, slot - 3)) begin
              y_errors++;
              $display("ERROR slot %0d: IM %0d sent a cell on CM %0d, out of service at the read plan", slot, i, c);
            end
          end
        if (cells > plan_y || cells > request_y) begin
          y_errors++;
          $display("ERROR slot %0d: IM %0d sent %0d CM cells, y %0d at the request and %0d at the read plan", slot,
                   i, cells, request_y, plan_y);
        end
        if (cells > 0 && plan_y == request_y) begin
          y_steady[plan_y]++;
          if (cells == plan_y) y_exact[plan_y]++;
        end
      end
    end
  end

  // Restarts of the last two CMs overlap under uniform 0.9, so y steps from
  // C to C - 1 to C - 2 and back, and the threshold follows it.
  task automatic test_fault_y_restarts(test_result result);
    int expected[DROP_REASONS];
    int low = C > 2 ? C - 2 : 1;
    int first;
    int second;
    logic [31:0] value;
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    for (int c = 0; c < C; c++) restart_from[c] = -1;
    y_errors = 0;
    for (int y = 0; y < 8; y++) begin
      y_steady[y] = 0;
      y_exact[y]  = 0;
    end
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(200);
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_y_watch = 1'b1;

    for (int round = 0; round < 8; round++) begin
      fx_write_in_slot(fr_addr(FR_RESTART_CM, 0), 32'h1 << (C - 1), dut_slot(cycle) + 1, first);
      restart_from[C-1] = (first + 1) & 32'hffff;
      if (C > 2) begin
        fx_write_in_slot(fr_addr(FR_RESTART_CM, 0), 32'h1 << (C - 2), first + 3, second);
        restart_from[C-2] = (second + 1) & 32'hffff;
        result.check(second == ((first + 3) & 32'hffff), $sformatf(
                     "second restart written in slot %0d, wanted %0d", second, first + 3));
      end
      wait_slots(24);
      fx_rd(fr_addr(FR_RESTART_CM, 0), value);
      result.check(value == 0, $sformatf("round %0d: RESTART_CM %02x 24 slots after the writes", round,
                                         value[7:0]));
      fx_rd(fr_addr(FR_CM_ACTIVE, 0), value);
      result.check(value == cms_built(), $sformatf("round %0d: CM_ACTIVE %02x after the restarts", round,
                                                   value[7:0]));
      wait_slots(scaled(400) + tb_random(8));
    end
    fx_y_watch = 1'b0;

    for (int y = low; y <= C; y++) begin
      $display("RESULT name=%s figure=bulks_of_y y=%0d steady=%0d exact=%0d", result.name, y, y_steady[y],
               y_exact[y]);
      result.check(y_exact[y] > 0, $sformatf("no bulk of exactly %0d cells while y was %0d", y, y));
    end
    result.check(y_errors == 0, $sformatf("%0d slots broke the CM mask or y", y_errors));
    fx_close_gaps();
    drain();
    fx_end(expected);
  endtask

  // IM 0 is restarted twice under traffic. Its held cells are discarded and
  // counted, its epoch advances, and its ports stay closed while it is out.
  task automatic test_fault_im_restart(test_result result);
    int expected[DROP_REASONS];
    int im = 0;
    int drain_slots = CFG.ib_cells + CFG.ib_cells / 8;
    int discards = 0;
    logic [31:0] epoch;
    logic [31:0] value;
    logic [23:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    int slots[$];
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(MC_CLEAR_SLOTS);
    tb_mc_random_map(7, 3, -1);
    mc_program(7);
    fx_start_checks();
    fx_calibrate_slot(result);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    watch_im = im;

    for (int round = 0; round < 2; round++) begin
      int out;
      int closed;
      fx_rd(fr_addr(FR_IM_EPOCH, 0), epoch);
      im_ready_slots.delete();
      im_taken_slots.delete();
      im_link_slots.delete();
      fx_write_in_slot(fr_addr(FR_RESTART_IM, 0), 32'h1 << im, dut_slot(cycle) + 1, out);
      out = (out + 1) & 32'hffff;
      marker_reset_slot[im] = (out + drain_slots) & 32'hffff;
      fx_rd(fr_addr(FR_IM_ACTIVE, 0), value);
      result.check(!value[im], $sformatf("round %0d: IM_ACTIVE %02x in slot %0d, IM %0d out of service from slot %0d",
                                         round, value[7:0], dut_slot(cycle), im, out));
      fx_rd(fr_addr(FR_RESTART_IM, 0), value);
      result.check(value[im], $sformatf("round %0d: RESTART_IM %02x while IM %0d restarts", round, value[7:0],
                                        im));

      // discard counts before the reset clears them
      fx_wait_slot(out + drain_slots - 12 - 2 * N);
      want_reg(FR_IB_QUEUED_CELLS, im, 0, $sformatf("round %0d: IM %0d QUEUED_CELLS before its reset", round,
                                                    im));
      fx_run_wants(result);
      fx_rd(fr_addr(FR_IB_OM_DROPS, im), value);
      discards += int'(value);
      fx_rd(fr_addr(FR_IB_MC_NO_PATH, im), value);
      discards += int'(value);
      for (int l = 0; l < N; l++) begin
        fx_rd(fr_addr(FR_IN_NO_PATH, im * N + l), value);
        discards += int'(value);
        in_base[im*N+l] = tb_port_in(im * N + l);
      end
      direct_base[im] = 0;
      central_base[im] = 0;
      for (int j = 0; j < K; j++) direct_base[im] += link_cells[im*K+j];
      for (int c = 0; c < C; c++) central_base[im] += link_cells[CM_IN_FIRST+c*K+im];
      marker_base[im] = markers_sent[im];

      // around the reset: status, a table read, the first cycle after it
      addrs.delete();
      if (round == 0) begin
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        addrs.push_back(fx_addr(FX_MC_LOW, 7));
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        addrs.push_back(fr_addr(FR_IN_CELLS, im * N));
        addrs.push_back(fr_addr(FR_IM_ACTIVE, 0));
        fx_read_slots(addrs, out + drain_slots - 1, values, errors, slots);
        foreach (slots[k]) begin
          int after = slot_after(slots[k], out + drain_slots);  // 0 and 1 are the reset slots
          if (k == 0 || k == 2)
            result.check(!errors[k] && values[k][8+im] == (after == 0 || after == 1), $sformatf(
                         "MODULE_RESET %08x in slot %0d, IM %0d held in reset from slot %0d", values[k],
                         slots[k], im, out + drain_slots));
          if (k == 1)
            result.check((after == 0 || after == 1) && !errors[k] && values[k] == tb_mc_map_word(7, 0),
                         $sformatf("multicast table read in slot %0d, IM %0d in reset from slot %0d: pslverr %0d, %08x",
                                   slots[k], im, out + drain_slots, errors[k], values[k]));
          if (k == 3)
            result.check(after == 2 && !errors[k] && values[k] == 0, $sformatf(
                         "ingress CELLS of IM %0d read in slot %0d, released in slot %0d: pslverr %0d, %0d", im,
                         slots[k], out + drain_slots + 2, errors[k], values[k]));
          if (k == 4)
            result.check(!errors[k] && values[k][im] == (after >= 3), $sformatf(
                         "IM_ACTIVE %08x in slot %0d, back in service from slot %0d", values[k], slots[k],
                         out + drain_slots + 3));
        end
      end else begin
        addrs.push_back(fr_addr(FR_IB_QUEUED_CELLS, im));
        addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
        fx_read_slots(addrs, out + drain_slots, values, errors, slots);
        result.check(errors[0], $sformatf("IM %0d answered in its own reset, slot %0d", im, slots[0]));
        result.check(!errors[1] && values[1][8+im] == (slot_after(slots[1], out + drain_slots) < 2), $sformatf(
                     "MODULE_RESET %08x in slot %0d, IM %0d held in reset from slot %0d", values[1], slots[1], im,
                     out + drain_slots));
      end
      wait_slots(8);

      // ports closed from the slot after the boundary until back in service
      closed = slots_within(im_ready_slots, out + 1, out + drain_slots + 2);
      result.check(closed == 0, $sformatf("round %0d: ports of IM %0d ready in %0d slots while out of service",
                                          round, im, closed));
      result.check(first_slot_from(im_taken_slots, out + 1) == ((out + drain_slots + 3) & 32'hffff), $sformatf(
                   "round %0d: IM %0d took its first beat in slot %0d, back in service in slot %0d", round, im,
                   first_slot_from(im_taken_slots, out + 1), out + drain_slots + 3));
      result.check(slots_within(im_link_slots, out + drain_slots, out + drain_slots + 1) == 0, $sformatf(
                   "round %0d: IM %0d sent a cell during its reset", round, im));
      fx_rd(fr_addr(FR_IM_EPOCH, 0), value);
      result.check(value[4*im+:4] == 4'(epoch[4*im+:4] + 1), $sformatf("round %0d: IM_EPOCH %08x after %08x",
                                                                       round, value, epoch));
      fx_rd(fr_addr(FR_RESTART_IM, 0), value);
      result.check(!value[im], $sformatf("round %0d: RESTART_IM %02x after the restart", round, value[7:0]));
      fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
      result.check(value[IRQ_RESTART_DONE] && irq, $sformatf("round %0d: IRQ_STATUS %02x, irq_o %0d", round,
                                                             value[7:0], irq));
      fx_wr(fr_addr(FR_IRQ_STATUS, 0), value);
      $display("RESULT name=%s figure=im_restart round=%0d out_of_service=%0d reset=%0d discards=%0d", result.name,
               round, out, out + drain_slots, discards);
      wait_slots(scaled(1000));
    end
    watch_im = -1;

    // cells of the restarted IM flow on without loss or reorder at the egress
    fx_close_gaps();
    drain();
    void'(tb_close_flows());
    result.check(tb_count(COUNT_LOST) == discards, $sformatf(
                 "%0d cells lost, the IM counted %0d discards before its resets", tb_count(COUNT_LOST), discards));
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    // the scoreboard's losses were counted by the IM counters its reset cleared
    want_reason_losses = discards;
    expected[DROP_LOST] = -discards;
    fx_end(expected);
  endtask

  // OM 2 is restarted under traffic. Cells queued toward it are discarded and
  // counted, new ones are no-path drops, and what it holds still leaves.
  task automatic test_fault_om_restart(test_result result);
    int expected[DROP_REASONS];
    int om = 2 % K;
    int out;
    int definite;
    int unsure;
    int om_drops = 0;
    int no_path = 0;
    logic [31:0] value;
    logic [23:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    int slots[$];
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b0, 1'b0);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(200);
    fx_start_checks();
    fx_calibrate_slot(result);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);
    watch_om = om;
    definite = 0;
    unsure = 0;

    // Round 0 reads the OM in the first cycle after its reset and round 1
    // inside it. An access in reset runs to the register block's time-out,
    // which is longer than a slot, so one restart cannot take both.
    for (int round = 0; round < 2; round++) begin
      int reset_slot = -1;
      om_valid_slots.delete();
      om_link_slots.delete();
      om_intake_slots.delete();
      fx_write_in_slot(fr_addr(FR_RESTART_OM, 0), 32'h1 << om, dut_slot(cycle) + 1, out);
      out = (out + 1) & 32'hffff;
      fx_rd(fr_addr(FR_OM_ACTIVE, 0), value);
      result.check(!value[om], $sformatf("round %0d: OM_ACTIVE %02x in slot %0d, OM %0d out of service from slot %0d",
                                         round, value[7:0], dut_slot(cycle), om, out));

      // MODULE_RESET in every slot gives the reset slot
      addrs.delete();
      for (int k = 0; k < 4 * CFG.ib_cells; k++) addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
      fx_read_until(addrs, 32'h1 << (16 + om), values, errors, slots);
      if (values.size() > 0 && !errors[$] && values[$][16+om]) begin
        reset_slot = slots[$];
        for (int p = om * N; p < om * N + N; p++) out_base[p] = tb_port_out(p);
        result.check(values.size() > 1 && slot_after(reset_slot, slots[$-1]) == 1, $sformatf(
                     "round %0d: MODULE_RESET not read in the slot before the reset of OM %0d in slot %0d", round,
                     om, reset_slot));
        addrs.delete();
        addrs.push_back(fr_addr(FR_OB_FREE_ROWS, om));
        if (round == 0) begin
          fx_read_slots(addrs, reset_slot + 2, values, errors, slots);
          result.check(!errors[0] && slot_after(slots[0], reset_slot) == 2 && values[0] == CFG.ib_cells, $sformatf(
                       "OM %0d read in slot %0d, released in slot %0d: pslverr %0d, FREE_ROWS %0d", om, slots[0],
                       reset_slot + 2, errors[0], values[0]));
        end else begin
          fx_read_slots(addrs, reset_slot + 1, values, errors, slots);
          result.check(errors[0] && slot_after(slots[0], reset_slot) == 1, $sformatf(
                       "OM %0d read in slot %0d, reset from slot %0d: pslverr %0d", om, slots[0], reset_slot,
                       errors[0]));
        end
      end
      result.check(reset_slot >= 0, $sformatf("round %0d: OM %0d was never held in reset", round, om));
      result.check(reset_slot < 0 || slot_after(reset_slot, out) >= 8, $sformatf(
                   "round %0d: OM %0d reset in slot %0d, out of service from slot %0d", round, om, reset_slot, out));
      wait_slots(4);
      fx_rd(fr_addr(FR_OM_ACTIVE, 0), value);
      result.check(value[om], $sformatf("round %0d: OM_ACTIVE %02x after the restart", round, value[7:0]));
      fx_rd(fr_addr(FR_RESTART_OM, 0), value);
      result.check(!value[om], $sformatf("round %0d: RESTART_OM %02x after the restart", round, value[7:0]));
      fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
      result.check(value[IRQ_RESTART_DONE] && irq, $sformatf("round %0d: IRQ_STATUS %02x, irq_o %0d", round,
                                                             value[7:0], irq));
      fx_wr(fr_addr(FR_IRQ_STATUS, 0), value);

      // nothing moved into or out of the OM while it was in reset
      result.check(slots_within(om_valid_slots, reset_slot, reset_slot + 1) == 0, $sformatf(
                   "round %0d: OM %0d ports raised tvalid during its reset", round, om));
      result.check(slots_within(om_link_slots, reset_slot, reset_slot + 1) == 0, $sformatf(
                   "round %0d: a link carried a cell into OM %0d during its reset", round, om));
      foreach (om_intake_slots[k]) begin
        if (slot_after(om_intake_slots[k], out) >= 0 && slot_after(reset_slot, om_intake_slots[k]) >= 0)
          definite++;
        else if (slot_after(om_intake_slots[k], out - 2) >= 0 &&
                 slot_after(reset_slot + 2, om_intake_slots[k]) >= 0)
          unsure++;
      end
      $display("RESULT name=%s figure=om_restart round=%0d out_of_service=%0d reset=%0d", result.name, round, out,
               reset_slot);
      wait_slots(scaled(500));

      // first cells after the reset
      if (reset_slot >= 0) begin
        int first_in = first_slot_from(om_link_slots, reset_slot);
        int first_out = first_slot_from(om_valid_slots, reset_slot);
        $display("RESULT name=%s figure=om_back round=%0d back_in_service=%0d first_link_cell=%0d first_egress=%0d",
                 result.name, round, reset_slot + 3, first_in, first_out);
        // The fill and the requests for link slot T use the mask of T - 5, so the
        // OM, back in the mask from b + 3, can take its first cell in b + 8.
        result.check(slots_within(om_link_slots, reset_slot, reset_slot + 7) == 0, $sformatf(
                     "round %0d: a link carried a cell into OM %0d before slot %0d, back in service in slot %0d",
                     round, om, reset_slot + 8, reset_slot + 3));
        // At load 0.6 the ports of one OM are offered more than two cells a slot.
        result.check(first_in >= 0 && slot_after(first_in, reset_slot) <= 32, $sformatf(
                     "round %0d: OM %0d took its first cell in slot %0d, back in service in slot %0d", round, om,
                     first_in, reset_slot + 3));
        result.check(first_out >= 0 && slot_after(first_out, first_in) >= 0 && slot_after(first_out, first_in) <= 16,
                     $sformatf("round %0d: OM %0d sent its first cell in slot %0d, took it in slot %0d", round, om,
                               first_out, first_in));
      end
    end
    watch_om = -1;
    wait_slots(scaled(1000));

    // discards and no-path drops are every cell lost, and nothing else is
    fx_close_gaps();
    drain();
    void'(tb_close_flows());
    for (int i = 0; i < K; i++) begin
      fx_rd(fr_addr(FR_IB_OM_DROPS, i), value);
      om_drops += int'(value);
      want_om_drops[i] = int'(value);
    end
    for (int p = 0; p < P; p++) begin
      fx_rd(fr_addr(FR_IN_NO_PATH, p), value);
      no_path += int'(value);
      in_base[p] = int'(value);
    end
    $display("RESULT name=%s figure=om_restart_losses om_drops=%0d no_path=%0d cells_to_om_out=%0d..%0d lost=%0d",
             result.name, om_drops, no_path, definite, definite + unsure, tb_count(COUNT_LOST));
    result.check(no_path >= definite && no_path <= definite + unsure, $sformatf(
                 "NO_PATH %0d, %0d to %0d cells reached ingress for OM %0d while it was out", no_path, definite,
                 definite + unsure, om));
    result.check(tb_count(COUNT_LOST) == om_drops + no_path, $sformatf(
                 "%0d cells lost, OM_DROPS %0d and NO_PATH %0d", tb_count(COUNT_LOST), om_drops, no_path));
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    // no-path drops are not admitted, and the scoreboard cannot tell them from discards
    want_reason_losses = om_drops + no_path;
    expected[DROP_NO_PATH] = no_path;
    expected[DROP_LOST] = -(om_drops + no_path);
    fx_end(expected);
  endtask

  // An OM, a CM and an IM are each restarted on an empty fabric, and traffic
  // then crosses the restarted module. The slot tables of the restarts hold
  // with nothing to drain, no cell is discarded and none is lost.
  task automatic fx_idle(test_result result, string what);
    int backlog = 0;
    traffic_on = 1'b0;
    drain();
    for (int p = 0; p < P; p++) backlog += tb_line_backlog(p);
    result.check(backlog == 0 && tb_count(COUNT_ACCEPTED) == tb_count(COUNT_DELIVERED) + tb_count(COUNT_LOST),
                 $sformatf("%s: fabric not empty before the restart, %0d cells at the line cards, %0d accepted, %0d left",
                           what, backlog, tb_count(COUNT_ACCEPTED), tb_count(COUNT_DELIVERED)));
  endtask

  task automatic fx_restart_done(test_result result, string what, fault_reg_e restart, fault_reg_e active,
                                 int index);
    logic [31:0] value;
    fx_rd(fr_addr(restart, 0), value);
    result.check(!value[index], $sformatf("%s: restart register %02x at the end", what, value[7:0]));
    fx_rd(fr_addr(active, 0), value);
    result.check(value[index], $sformatf("%s: service bits %02x at the end", what, value[7:0]));
    fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
    result.check(value[IRQ_RESTART_DONE] && irq, $sformatf("%s: IRQ_STATUS %02x, irq_o %0d", what, value[7:0], irq));
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), value);
  endtask

  task automatic test_fault_restart_idle(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int om = K - 1;
    int cm = C / 2;
    int drain_slots = CFG.ib_cells + CFG.ib_cells / 8;
    int out;
    int reset_slot;
    int forwarded_base;
    int cells_before;
    int cells_after;
    logic [31:0] value;
    logic [31:0] epoch;
    logic [23:0] addrs[$];
    logic [31:0] values[$];
    bit errors[$];
    int slots[$];
    no_drops(expected);
    fx_clear_wants();
    set_ctrl(1'b1, 1'b1);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(100);
    fx_start_checks();
    fx_calibrate_slot(result);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_RESTART_DONE);
    fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);

    // OM: with nothing to send, the drain ends at the first boundary it may
    fx_idle(result, "OM restart");
    fx_write_in_slot(fr_addr(FR_RESTART_OM, 0), 32'h1 << om, dut_slot(cycle) + 1, out);
    out = (out + 1) & 32'hffff;
    addrs.delete();
    for (int k = 0; k < 32; k++) addrs.push_back(fr_addr(FR_MODULE_RESET, 0));
    fx_read_until(addrs, 32'h1 << (16 + om), values, errors, slots);
    reset_slot = values.size() > 0 && !errors[$] && values[$][16+om] ? slots[$] : -1;
    result.check(reset_slot >= 0 && slot_after(reset_slot, out) == 8, $sformatf(
                 "idle OM %0d out of service from slot %0d, held in reset from slot %0d", om, out, reset_slot));
    for (int p = om * N; p < om * N + N; p++) out_base[p] = tb_port_out(p);
    wait_slots(4);
    fx_restart_done(result, "idle OM", FR_RESTART_OM, FR_OM_ACTIVE, om);
    fx_rd(fr_addr(FR_OB_FREE_ROWS, om), value);
    result.check(value == CFG.ob_cells, $sformatf("OM %0d FREE_ROWS %0d after its restart", om, value));
    for (int p = om * N; p < om * N + N; p++) begin
      fx_rd(24'(tb_reg(REG_EGRESS_CELLS, p)), value);
      result.check(value == 0, $sformatf("egress %0d CELLS %0d after the restart of OM %0d", p, value, om));
    end
    $display("RESULT name=%s figure=idle_om_restart out_of_service=%0d reset=%0d", result.name, out, reset_slot);
    cells_before = 0;
    for (int p = om * N; p < om * N + N; p++) cells_before += tb_port_out(p);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(1000));
    cells_after = 0;
    for (int p = om * N; p < om * N + N; p++) cells_after += tb_port_out(p);
    result.check(cells_after > cells_before, $sformatf("OM %0d sent nothing after its restart", om));

    // CM: the slot table runs as under load
    fx_idle(result, "CM restart");
    fx_write_in_slot(fr_addr(FR_RESTART_CM, 0), 32'h1 << cm, dut_slot(cycle) + 1, out);
    out = (out + 1) & 32'hffff;
    addrs.delete();
    addrs.push_back(fr_addr(FR_CM_ACTIVE, 0));
    fx_read_slots(addrs, out, values, errors, slots);
    result.check(!errors[0] && !values[0][cm], $sformatf("CM_ACTIVE %02x in slot %0d, CM %0d out of service from %0d",
                                                         values[0][7:0], slots[0], cm, out));
    addrs.delete();
    addrs.push_back(fr_addr(FR_CM_FORWARDED, cm));
    fx_read_slots(addrs, out + 4, values, errors, slots);
    result.check(errors[0], $sformatf("CM %0d answered in its reset, slot %0d", cm, slots[0]));
    forwarded_base = cm_in_cells(cm);
    fx_wait_slot(out + 8);
    fx_restart_done(result, "idle CM", FR_RESTART_CM, FR_CM_ACTIVE, cm);
    fx_rd(fr_addr(FR_CM_FORWARDED, cm), value);
    result.check(value == 0, $sformatf("CM %0d CELLS_FORWARDED %0d after its restart", cm, value));
    $display("RESULT name=%s figure=idle_cm_restart out_of_service=%0d", result.name, out);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.9);
    wait_slots(scaled(1000));
    result.check(cm_in_cells(cm) > forwarded_base, $sformatf("CM %0d carried nothing after its restart", cm));

    // IM: a drain with nothing to discard, then the reset and a new epoch
    fx_idle(result, "IM restart");
    fx_rd(fr_addr(FR_IM_EPOCH, 0), epoch);
    fx_write_in_slot(fr_addr(FR_RESTART_IM, 0), 32'h1 << im, dut_slot(cycle) + 1, out);
    out = (out + 1) & 32'hffff;
    marker_reset_slot[im] = (out + drain_slots) & 32'hffff;
    fx_wait_slot(out + drain_slots - 12 - 2 * N);
    want_reg(FR_IB_QUEUED_CELLS, im, 0, $sformatf("idle IM %0d QUEUED_CELLS before its reset", im));
    want_reg(FR_IB_OM_DROPS, im, 0, $sformatf("idle IM %0d OM_DROPS before its reset", im));
    want_reg(FR_IB_MC_NO_PATH, im, 0, $sformatf("idle IM %0d MC_NO_PATH before its reset", im));
    for (int l = 0; l < N; l++)
      want_reg(FR_IN_NO_PATH, im * N + l, 0, $sformatf("idle IM %0d port %0d NO_PATH before its reset", im, l));
    fx_run_wants(result);
    // nothing leaves the IM in its reset, so its bases are taken there
    fx_wait_slot(out + drain_slots + 1);
    for (int l = 0; l < N; l++) in_base[im*N+l] = tb_port_in(im * N + l);
    direct_base[im] = 0;
    central_base[im] = 0;
    for (int j = 0; j < K; j++) direct_base[im] += link_cells[im*K+j];
    for (int c = 0; c < C; c++) central_base[im] += link_cells[CM_IN_FIRST+c*K+im];
    marker_base[im] = markers_sent[im];
    fx_wait_slot(out + drain_slots + 4);
    fx_restart_done(result, "idle IM", FR_RESTART_IM, FR_IM_ACTIVE, im);
    fx_rd(fr_addr(FR_IM_EPOCH, 0), value);
    result.check(value[4*im+:4] == 4'(epoch[4*im+:4] + 1) && (value & ~(32'hf << (4 * im))) ==
                 (epoch & ~(32'hf << (4 * im))), $sformatf("IM_EPOCH %08x after %08x, IM %0d restarted", value,
                                                            epoch, im));
    for (int l = 0; l < N; l++) begin
      fx_rd(fr_addr(FR_IN_CELLS, im * N + l), value);
      result.check(value == 0, $sformatf("ingress %0d CELLS %0d after the restart of IM %0d", im * N + l, value, im));
    end
    $display("RESULT name=%s figure=idle_im_restart out_of_service=%0d reset=%0d", result.name, out,
             out + drain_slots);
    cells_before = 0;
    for (int l = 0; l < N; l++) cells_before += tb_port_in(im * N + l);
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(1000));
    cells_after = 0;
    for (int l = 0; l < N; l++) cells_after += tb_port_in(im * N + l);
    result.check(cells_after > cells_before, $sformatf("IM %0d took nothing after its restart", im));

    drain();
    result.check(tb_count(COUNT_LOST) == 0, $sformatf("%0d cells lost", tb_count(COUNT_LOST)));
    for (int c = 0; c < C; c++)
      want_reg(FR_CM_FORWARDED, c, cm_in_cells(c) - (c == cm ? forwarded_base : 0), $sformatf(
               "CM %0d CELLS_FORWARDED", c));
    fx_run_wants(result);
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_end(expected);
  endtask

  // Reset in mid-traffic with multicast, then unit and table access in the first cycles after it.
  task automatic test_fault_reset_mcast(test_result result);
    int expected[DROP_REASONS];
    logic [31:0] value;
    bit error;
    int waited;
    fx_clear_wants();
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
    fx_start_checks();
    start_traffic(PATTERN_UNIFORM, 1'b0, 0.6);
    wait_slots(scaled(3000));
    drain();
    mc_check_copies(result, 0);
    no_drops(expected);
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- LOG CLEAR AGAINST AN EVENT
  longint irq_rise_cycle = -1;
  logic irq_before = 1'b0;

  always @(posedge clk) begin
    if (!irq_before && irq) irq_rise_cycle = cycle;
    irq_before = irq;
  end

  // A write whose setup phase is cycle start, or the next cycle once that has passed. Returns
  // the cycle of its pready.
  task automatic fx_write_at(logic [23:0] addr, logic [31:0] data, longint start, output longint done);
    int waited = 0;
    @(negedge clk);
    while (cycle < start) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b1;
    paddr = addr;
    pwdata = data;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && waited < 16) begin
      @(negedge clk);
      #0.9;
      waited++;
    end
    done = cycle;
    if (!pready || pslverr) monitor_error($sformatf("APB write to %06x failed", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
  endtask

  // One hit in phase 3 on the direct link from IM im to OM om, set up but for INJ_COUNT
  task automatic fx_arm_hit(int im, int om);
    int data;
    tb_inject_fields(0, 3, BIT_DATA_LOW, 1);
    for (int step = 0; step < 2; step++)
      fx_wr(24'(tb_inject_addr(int'(INJ_DIRECT), im, om, 1, step, data)), 32'(data));
  endtask

  // INJ_COUNT written with its setup phase in phase 3, returning the cycle of that phase. The
  // injector then takes it just after a slot boundary, which leaves the most room before the hit.
  task automatic fx_fire_hit(int im, int om, output longint start);
    int data;
    longint done;
    @(negedge clk);
    while (dut_phase(cycle) != 2) @(negedge clk);
    start = cycle + 1;
    irq_rise_cycle = -1;
    fx_write_at(24'(tb_inject_addr(int'(INJ_DIRECT), im, om, 1, 2, data)), 32'(data), start, done);
    inject_slots_expected++;
  endtask

  task automatic fx_wait_irq(test_result result, string what, output longint rise);
    for (int t = 0; t < 64 && irq_rise_cycle < 0; t++) @(posedge clk);
    rise = irq_rise_cycle;
    result.check(rise > 0, $sformatf("%s raised no interrupt", what));
  endtask

  // Log entry of a link event on OM om from the direct link of IM im
  function automatic logic [31:0] link_entry(int im, int om, longint rise);
    return {16'(dut_slot(rise - 3)), 1'b1, 2'b00, 2'(UNIT_OM), 3'(om), 4'(im), 4'(EVENT_LINK)};
  endfunction

  // An error event and a clear of the log, or of FIRST_ERROR, from two cycles before it to
  // two cycles after. The event shows in IRQ_STATUS three cycles after the OM raises it, the
  // fault manager logs it in the cycle after that, and it takes a write two cycles before
  // pready_o. A clear whose pready_o comes in the cycle irq_o rises is therefore taken in the
  // cycle the event is logged.
  task automatic test_fault_log_clear(test_result result);
    int expected[DROP_REASONS];
    int om = 1 % K;
    int first_im = 2 % K;
    int second_im = 3 % K;
    longint start;
    longint rise;
    longint done;
    longint delay;
    longint latency;
    longint setup;
    int same_cycle[2] = '{0, 0};
    no_drops(expected);
    fx_clear_wants();
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p * 5 + 2) % P, 0, FAULT_NONE));
    drain();
    fx_start_checks();
    fx_calibrate_slot(result);
    fx_excused[direct_rx_link(first_im, om)] = 1'b1;
    fx_excused[direct_rx_link(second_im, om)] = 1'b1;
    fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 0);
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    irq_enabled = 1'b1;
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 32'h1 << IRQ_LINK_ERROR);

    // calibration
    fx_clear_events();
    fx_arm_hit(first_im, om);
    fx_fire_hit(first_im, om, start);
    fx_wait_irq(result, "calibration hit", rise);
    delay = rise - start;
    wait_slots(4);
    setup = cycle + 2;
    fx_write_at(fr_addr(FR_LOG_COUNT, 0), 0, setup, done);
    latency = done - setup;
    $display("irq_o rises %0d cycles after the INJ_COUNT setup phase, a fault-manager write takes %0d",
             delay, latency);

    for (int target = 0; target < 2; target++)
      for (int offset = -2; offset <= 2; offset++) begin
        fault_reg_e cleared = target == 0 ? FR_LOG_COUNT : FR_FIRST_ERROR;
        logic [31:0] first_entry;
        logic [31:0] second_entry;
        logic [31:0] value;
        logic [31:0] entries[8];
        logic [31:0] causes;
        int seen;
        string what;

        // earlier event, captured and logged
        fx_clear_events();
        fx_arm_hit(first_im, om);
        fx_fire_hit(first_im, om, start);
        fx_wait_irq(result, "first hit", rise);
        first_entry = link_entry(first_im, om, rise);
        wait_slots(4);
        fx_wr(fr_addr(FR_IRQ_STATUS, 0), 32'hff);

        // second event with the clear placed against it
        fx_arm_hit(second_im, om);
        fx_fire_hit(second_im, om, start);
        fx_write_at(fr_addr(cleared, 0), 0, start + delay + offset - latency, done);
        fx_wait_irq(result, "second hit", rise);
        seen = int'(done - rise);
        second_entry = link_entry(second_im, om, rise);
        what = $sformatf("%s cleared at offset %0d", cleared.name(), seen);
        result.check(seen == offset, $sformatf("%s, placed for offset %0d", what, offset));
        if (seen == 0) same_cycle[target]++;
        wait_slots(4);

        fx_rd(fr_addr(FR_FIRST_ERROR, 0), value);
        if (target == 0)
          result.check(value == first_entry, $sformatf("%s: FIRST_ERROR %08x, expected the earlier event %08x",
                                                       what, value, first_entry));
        else if (seen <= 0)
          result.check(value == second_entry, $sformatf("%s: FIRST_ERROR %08x, expected the event %08x", what,
                                                        value, second_entry));
        else
          result.check(value == 0, $sformatf("%s: FIRST_ERROR %08x, expected 0", what, value));

        fx_rd(fr_addr(FR_LOG_COUNT, 0), value);
        for (int e = 0; e < 8; e++) fx_rd(fr_addr(FR_LOG, e), entries[e]);
        if (target == 0) begin
          int count = seen <= 0 ? 1 : 0;
          result.check(value == 32'(count), $sformatf("%s: LOG_COUNT %0d, expected %0d", what, value, count));
          for (int e = 0; e < 8; e++) begin
            logic [31:0] entry = e == 0 && count == 1 ? second_entry : 32'h0;
            result.check(entries[e] == entry, $sformatf("%s: LOG[%0d] %08x, expected %08x", what, e, entries[e],
                                                        entry));
          end
        end else begin
          result.check(value == 2, $sformatf("%s: LOG_COUNT %0d, expected 2", what, value));
          result.check(entries[0] == first_entry && entries[1] == second_entry, $sformatf(
                       "%s: LOG[0] %08x and LOG[1] %08x, expected %08x and %08x", what, entries[0], entries[1],
                       first_entry, second_entry));
        end

        for (int k = 0; k < EVENT_KINDS; k++) begin
          fx_rd(fr_addr(FR_EVENTS, k), value);
          result.check(value == (k == EVENT_LINK ? 2 : 0), $sformatf("%s: EVENTS[%0d] reads %0d", what, k, value));
        end

        // CAPTURE only when FIRST_ERROR was empty at the second event
        fx_rd(fr_addr(FR_IRQ_STATUS, 0), value);
        causes = 32'h1 << IRQ_LINK_ERROR;
        if (target == 1 && seen <= 0) causes |= 32'h1 << IRQ_CAPTURE;
        result.check(value[7:0] == causes[7:0], $sformatf("%s: IRQ_STATUS %02x, expected %02x", what, value[7:0],
                                                          causes[7:0]));
        $display("%s: first %08x, second %08x", what, first_entry, second_entry);
      end

    for (int target = 0; target < 2; target++)
      result.check(same_cycle[target] > 0, $sformatf("no clear of %s landed in the cycle of its event",
                                                     target == 0 ? "LOG_COUNT" : "FIRST_ERROR"));
    fx_clear_events();
    fx_wr(fr_addr(FR_IRQ_ENABLE, 0), 0);
    irq_enabled = 1'b0;
    fx_close_gaps();
    drain();
    fx_end(expected);
  endtask

  // ---------------------------------------------------------------- ERROR-RATE SATURATION
  // Hits in consecutive slots on one idle link, returning once the injector is done
  task automatic fx_rate_hits(test_result result, int im, int om, int count);
    logic [31:0] value;
    inject(result, INJ_DIRECT, im, om, count);
    for (int t = 0; t < count + 64; t += 16) begin
      wait_slots(16);
      fx_rd(fr_addr(FR_INJ_COUNT, 0), value);
      if (value[15:0] == 0) break;
    end
    result.check(value[15:0] == 0, $sformatf("%0d of %0d hits still to make", value[15:0], count));
    wait_slots(4);
  endtask

  task automatic fx_check_trip(test_result result, int im, int om, bit tripped, string what);
    logic [31:0] link_bit = 32'(tb_fault_reg(int'(FR_DIRECT_BIT), im * 8 + om));
    logic [31:0] value;
    fx_rd(fr_addr(FR_DIRECT_TRIPPED, im), value);
    result.check(((value & link_bit) != 0) == tripped, $sformatf("%s: DIRECT_TRIPPED %08x, link %s", what, value,
                                                                 tripped ? "tripped" : "in service"));
    fx_rd(fr_addr(FR_DIRECT_ACTIVE, im), value);
    result.check(((value & link_bit) == 0) == tripped, $sformatf("%s: DIRECT_ACTIVE %08x, link %s", what, value,
                                                                 tripped ? "tripped" : "in service"));
  endtask

  task automatic fx_restore_link(int im, int om);
    logic [31:0] link_bit = 32'(tb_fault_reg(int'(FR_DIRECT_BIT), im * 8 + om));
    logic [31:0] mask;
    fx_wr(fr_addr(FR_DIRECT_TRIPPED, im), link_bit);
    fx_rd(fr_addr(FR_DIRECT_MASK, im), mask);
    fx_wr(fr_addr(FR_DIRECT_MASK, im), mask | link_bit);
    direct_down[im][om] = 1'b0;
    settings_slot = slot_now();
    wait_slots(4);
  endtask

  // The 8-bit errored-slot counter of a link in a window that never ends (ERR_WINDOW 0). With
  // ERR_THRESHOLD 255 the 255th errored slot trips the link. Put back in service, the link must
  // not trip again in that window, however many slots fail, because its counter stays at 255.
  // A write of ERR_THRESHOLD starts a new window, in which it trips at 255 again.
  task automatic test_fault_rate_saturation(test_result result);
    int expected[DROP_REASONS];
    int im = 1 % K;
    int om = 2 % K;
    int hits = 0;
    logic [31:0] value;
    no_drops(expected);
    fx_clear_wants();
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p * 3 + 1) % P, 0, FAULT_NONE));
    drain();
    fx_start_checks();
    fx_excused[direct_rx_link(im, om)] = 1'b1;
    fx_calibrate_slot(result);
    fx_clear_events();
    fx_wr(fr_addr(FR_INJ_DONE, 0), 0);
    fx_wr(fr_addr(FR_ERR_WINDOW, 0), 0);
    fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 255);
    tb_inject_fields(0, 1, BIT_DATA_LOW, 1);

    for (int window = 0; window < 2; window++) begin
      if (window == 1) fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 255);
      fx_rate_hits(result, im, om, 254);
      fx_check_trip(result, im, om, 1'b0, $sformatf("window %0d, 254 errored slots", window));
      fx_rate_hits(result, im, om, 1);
      fx_check_trip(result, im, om, 1'b1, $sformatf("window %0d, 255 errored slots", window));
      hits += 255;
      direct_down[im][om] = 1'b1;
      fx_restore_link(im, om);
    end
    fx_rate_hits(result, im, om, 300);
    fx_check_trip(result, im, om, 1'b0, "second window, 300 errored slots after the trip");
    hits += 300;

    fx_rd(fr_addr(FR_EVENTS, EVENT_LINK), value);
    result.check(value == 32'(hits), $sformatf("EVENTS[%0d] reads %0d, expected %0d", EVENT_LINK, value, hits));
    fx_wr(fr_addr(FR_ERR_WINDOW, 0), 256);
    fx_wr(fr_addr(FR_ERR_THRESHOLD, 0), 4);
    fx_clear_events();
    fx_end(expected);
  endtask

  task automatic run_fault_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      "fault_failover": test_fault_failover(result);
      "fault_cm_remove_match": test_fault_cm_remove_match(result);
      "fault_y_steps": test_fault_y_steps(result);
      "fault_direct": test_fault_direct(result);
      "fault_ecc_head": test_fault_ecc_head(result);
      "fault_ecc_mcast": test_fault_ecc_mcast(result);
      "fault_classes": test_fault_classes(result);
      "fault_reset_mcast": test_fault_reset_mcast(result);
      "fault_cm_restart": test_fault_cm_restart(result);
      "fault_y_restarts": test_fault_y_restarts(result);
      "fault_trailing_loss": test_fault_trailing_loss(result);
      "fault_im_restart": test_fault_im_restart(result);
      "fault_om_restart": test_fault_om_restart(result);
      "fault_restart_idle": test_fault_restart_idle(result);
      "fault_messages": test_fault_messages(result);
      "fault_link_bits": test_fault_link_bits(result);
      "fault_age_marker": test_fault_age_marker(result);
      "fault_log_clear": test_fault_log_clear(result);
      "fault_rate_saturation": test_fault_rate_saturation(result);
      default: found = 1'b0;
    endcase
    if (fx_end_pending) begin
      fx_reconcile(result);
      fx_release_excused();
      fx_finish(result, fx_expected);
    end
  endtask
