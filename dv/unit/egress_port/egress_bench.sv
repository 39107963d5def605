// Bench for one egress port against a zlib CRC and a sequence reference.
module egress_bench
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter int PORT_UT = 21,
    parameter string BUILD = "full"
);

  localparam int N = CFG.ports_per_module;
  localparam int OM_UT = PORT_UT / N;
  localparam int LPORT_UT = PORT_UT % N;
  localparam int SOURCES = 6;
  localparam int K_MODULES = CFG.modules;
  localparam int SEQ_MOD = 1 << SEQ_W;

  import "DPI-C" function int tb_crc32(
    input bit [  63:0] tag,
    input bit [1023:0] cell_bits
  );
  import "DPI-C" function int tb_crc32_check_value();

  // ---------------------------------------------------------------- CLOCK AND PHASE
  logic clk = 1'b0;
  logic rst_n = 1'b0;  // the OM's own reset
  logic keep_rst_n = 1'b0;  // the fabric reset, which also holds rst_n low
  logic [1:0] phase = '0;
  longint cycle = 0;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    phase <= phase + 1'b1;
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------- DUT
  rsf_ctrl_t ctrl;
  logic beat_valid;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_data;
  logic [SIDE_W-1:0] beat_side;
  logic beat_last;
  logic [BEAT_W-1:0] tdata;
  logic tvalid;
  logic tlast;
  logic [7:0] tuser;
  logic tready;
  logic stalled;
  logic port_idle;
  rsf_reg_req_t reg_req;
  rsf_reg_rsp_t reg_rsp;

  rsf_egress_port #(
      .CFG(CFG)
  ) u_port (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .keep_rst_ni    (keep_rst_n),
      .port_index_i   (PORT_W'(PORT_UT)),
      .phase_i        (phase),
      .ctrl_i         (ctrl),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_data_i    (beat_data),
      .beat_side_i    (beat_side),
      .beat_last_i    (beat_last),
      .m_axis_tdata_o (tdata),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .m_axis_tready_i(tready),
      .stalled_o      (stalled),
      .idle_o         (port_idle),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp)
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

  // ---------------------------------------------------------------- FAILURES
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------- CELLS
  typedef enum int {
    FAULT_NONE,
    FAULT_DATA,
    FAULT_CRC,
    FAULT_TAG,
    FAULT_OM,
    FAULT_PORT
  } fault_e;

  class cell_tx;
    logic [BEATS-1:0][BEAT_W-1:0] beats;
    logic [SIDE_W-1:0] tag;
    logic [31:0] crc;
    bit sync;
  endclass

  // Tag fields by bit position, low to high
  function automatic logic [SIDE_W-1:0] make_tag(int src, int om, logic [7:0] ports, bit cls,
                                                 bit mcast, bit epoch, int seq, int group);
    logic [SIDE_W-1:0] tag = '0;
    tag[5:0] = 6'(src);
    tag[8:6] = 3'(om);
    tag[16:9] = ports;
    tag[17] = cls;
    tag[18] = mcast;
    tag[22:19] = 4'(epoch);
    tag[38:23] = 16'(seq);
    tag[48:39] = 10'(group);
    return tag;
  endfunction

  function automatic cell_tx make_cell(logic [SIDE_W-1:0] tag, fault_e fault);
    cell_tx tx = new();
    int beat;
    int position;
    for (int w = 0; w < BEATS * BEAT_W / 32; w++) tx.beats[w/8][32*(w%8)+:32] = rand32();
    tx.tag = tag;
    tx.crc = 32'(tb_crc32(tx.tag, tx.beats));
    tx.sync = 1'b0;
    beat = below(BEATS);
    position = below(BEAT_W);
    case (fault)
      FAULT_DATA: tx.beats[beat][position] = !tx.beats[beat][position];
      FAULT_CRC: tx.crc[position%32] = !tx.crc[position%32];
      FAULT_TAG: tx.tag[position%SIDE_W] = !tx.tag[position%SIDE_W];
      default: ;
    endcase
    return tx;
  endfunction

  // A sync marker as the output buffer hands it on: idle data, the flow's tag, the marker bit in
  // beat 1 side and the CRC over the tag and the idle beats.
  function automatic cell_tx make_marker(logic [SIDE_W-1:0] tag, fault_e fault);
    cell_tx tx = new();
    for (int b = 0; b < BEATS; b++) tx.beats[b] = IDLE_DATA;
    tx.tag  = tag;
    tx.crc  = 32'(tb_crc32(tx.tag, tx.beats));
    tx.sync = 1'b1;
    if (fault == FAULT_CRC) tx.crc[below(32)] ^= 1'b1;
    if (fault == FAULT_TAG) tx.tag[below(SIDE_W)] ^= 1'b1;
    return tx;
  endfunction

  // ---------------------------------------------------------------- SOURCE STREAMS
  int next_seq[SOURCES] [2];
  bit epoch_of[SOURCES];

  function automatic logic [7:0] port_bit();
    return 8'(1 << LPORT_UT);
  endfunction

  function automatic cell_tx stream_cell(int gap_percent, int late_percent, int epoch_percent,
                                         int mcast_percent, int fault_percent);
    int src = below(SOURCES);
    bit cls = below(2) == 1;
    int seq;
    fault_e fault = FAULT_NONE;
    int om = OM_UT;
    logic [7:0] ports = port_bit();
    bit mcast = below(100) < mcast_percent;
    if (below(100) < fault_percent) fault = fault_e'(1 + below(5));
    if (fault == FAULT_OM) om = (OM_UT + 1 + below(K_MODULES - 1)) % K_MODULES;
    if (fault == FAULT_PORT) ports = 8'(rand32()) & ~port_bit();
    else if (mcast) ports |= 8'(rand32());
    if (mcast) begin
      seq = int'(rand32() % SEQ_MOD);
    end else begin
      if (below(100) < epoch_percent) begin
        epoch_of[src] = !epoch_of[src];
        next_seq[src][cls] = int'(rand32() % SEQ_MOD);
      end
      if (below(100) < late_percent) begin
        seq = (next_seq[src][cls] - 1 - below(20) + SEQ_MOD) % SEQ_MOD;
      end else begin
        if (below(100) < gap_percent)
          next_seq[src][cls] = (next_seq[src][cls] + 1 + below(6)) % SEQ_MOD;
        seq = next_seq[src][cls];
        next_seq[src][cls] = (next_seq[src][cls] + 1) % SEQ_MOD;
      end
    end
    return make_cell(
        make_tag(
            SOURCES * 5 + src, om, ports, cls, mcast, epoch_of[src], seq, below(MCAST_GROUPS)
        ),
        fault
    );
  endfunction

  // ---------------------------------------------------------------- REFERENCE
  typedef struct {
    logic [BEATS-1:0][BEAT_W-1:0] beats;
    logic [7:0] user;
  } expect_t;

  typedef enum int {
    CNT_SENT,
    CNT_CRC,
    CNT_MISROUTE,
    CNT_LOST,
    CNT_REORDERED,
    CNT_STALL_DROP,
    CNT_STALL_EVENT
  } counter_e;

  expect_t expected[$];
  longint want_count[7];
  bit context_valid[128];
  bit context_epoch[128];
  int context_expected[128];

  longint sync_lost;  // gaps counted by markers

  function automatic void reference_cell(logic [BEATS-1:0][BEAT_W-1:0] beats,
                                         logic [SIDE_W-1:0] tag, logic [31:0] crc, bit stall_drop,
                                         bit sync);
    int src = int'(tag[5:0]);
    int om = int'(tag[8:6]);
    bit cls = tag[17];
    bit mcast = tag[18];
    bit epoch = tag[19];
    int seq = int'(tag[38:23]);
    int index = int'(cls) * 64 + src;
    if (32'(tb_crc32(tag, beats)) != crc) begin
      want_count[CNT_CRC]++;
      return;
    end
    if (om != OM_UT || !tag[9+LPORT_UT]) begin
      want_count[CNT_MISROUTE]++;
      return;
    end
    // A marker moves a known context forward to its stamp and is never sent
    if (sync) begin
      if (!mcast && context_valid[index] && context_epoch[index] == epoch) begin
        int distance = (seq - context_expected[index] + SEQ_MOD) % SEQ_MOD;
        if (distance != 0 && distance < SEQ_MOD / 2) begin
          want_count[CNT_LOST] += distance;
          sync_lost += distance;
          context_expected[index] = seq;
        end
      end
      return;
    end
    if (!mcast) begin
      if (!context_valid[index] || context_epoch[index] != epoch) begin
        context_valid[index] = 1'b1;
        context_epoch[index] = epoch;
        context_expected[index] = (seq + 1) % SEQ_MOD;
      end else begin
        int distance = (seq - context_expected[index] + SEQ_MOD) % SEQ_MOD;
        if (distance == 0) begin
          context_expected[index] = (seq + 1) % SEQ_MOD;
        end else if (distance < SEQ_MOD / 2) begin
          want_count[CNT_LOST] += distance;
          context_expected[index] = (seq + 1) % SEQ_MOD;
        end else begin
          want_count[CNT_REORDERED]++;
        end
      end
    end
    if (stall_drop) begin
      want_count[CNT_STALL_DROP]++;
      return;
    end
    begin
      expect_t want;
      want.beats = beats;
      want.user  = {mcast, cls, 6'(src)};
      expected.push_back(want);
    end
  endfunction

  // ---------------------------------------------------------------- OUTPUT BUFFER MODEL
  cell_tx send_queue[$];
  cell_tx current;
  int current_beat;
  int gap_percent = 0;
  bit current_stall_drop;

  // ---------------------------------------------------------------- LINE CARD AND STALL REFERENCE
  int ready_percent = 100;
  bit hold_low = 1'b0;
  int stall_timer;
  bit stall_ref;
  int receive_stalls;
  bit count_receive_stalls = 1'b0;
  int expect_beat;
  longint sent_cells;
  logic [BEAT_W-1:0] last_tdata;
  logic last_tlast;
  logic [7:0] last_tuser;
  bit last_wait;
  int take_budget = -1;  // beats the line card takes before it holds, -1 without limit
  bit enabled_before = 1'b0;  // the OM reset was off at the previous edge
  bit line_before = 1'b0;  // a beat was offered at the previous edge and not the last one taken

  always @(posedge clk) begin
    if (!keep_rst_n) begin
      tready <= 1'b0;
      enabled_before = 1'b0;
      line_before = 1'b0;
    end else begin
      // The port works in a cycle that started and ended out of the OM reset. Its counters count
      // in every cycle that ends out of it. The line stage runs through it.
      automatic bit enabled = enabled_before && rst_n;
      // Stall reference
      automatic bit stall_now = stall_ref;
      if (stalled !== stall_ref)
        fail($sformatf("stalled is %0d, reference %0d", stalled, stall_ref));
      if (tvalid && !stalled && port_idle) fail("idle while a cell is offered");
      if (tready) begin
        stall_ref = 1'b0;
      end else if (tvalid && phase == 2'd0 && ctrl.stall_slots != 0 && enabled
                   && stall_timer >= int'(ctrl.stall_slots) && !stall_ref) begin
        stall_ref = 1'b1;
        want_count[CNT_STALL_EVENT]++;
      end
      if (!tvalid || tready) stall_timer = 0;
      else if (phase == 2'd0) stall_timer++;

      // Only the cell on the line may be offered while the port is not enabled
      if (tvalid && !enabled && !line_before) fail("new cell offered in the OM reset");
      line_before = tvalid && !(tready && tlast);

      // AXI4-Stream stability
      if (last_wait && (!tvalid || tdata != last_tdata || tlast != last_tlast || tuser != last_tuser))
        fail("m_axis changed while waiting");
      last_wait  = tvalid && !tready;
      last_tdata = tdata;
      last_tlast = tlast;
      last_tuser = tuser;

      // Output check
      if (tvalid && tready) begin
        if (expected.size() == 0) begin
          fail("unexpected beat");
        end else begin
          if (tdata != expected[0].beats[expect_beat]) fail("beat data mismatch");
          if (tuser != expected[0].user)
            fail($sformatf("tuser %h expected %h", tuser, expected[0].user));
          if (tlast != (expect_beat == BEATS - 1)) fail("tlast misplaced");
          expect_beat++;
          if (expect_beat == BEATS) begin
            expect_beat = 0;
            void'(expected.pop_front());
            if (rst_n) want_count[CNT_SENT]++;
          end
        end
        if (take_budget > 0) take_budget--;
      end

      // Input beats
      if (beat_valid && !beat_ready && count_receive_stalls) receive_stalls++;
      if (beat_valid && beat_ready) begin
        if (stall_now) current_stall_drop = 1'b1;
        current_beat++;
        if (current_beat == BEATS) begin
          reference_cell(current.beats, current.tag, current.crc, current_stall_drop, current.sync);
          current = null;
        end
      end
      if (!(beat_valid && !beat_ready)) begin
        if (current == null && send_queue.size() > 0 && below(100) >= gap_percent) begin
          current = send_queue.pop_front();
          current_beat = 0;
          current_stall_drop = 1'b0;
        end
        if (current != null && (current_beat != 0 || below(
                100
            ) >= gap_percent) && below(
                100
            ) >= gap_percent / 2) begin
          beat_valid <= 1'b1;
          beat_data <= current.beats[current_beat];
          beat_side <= (current_beat == 0) ? current.tag : (current_beat == BEATS - 1)
              ? SIDE_W'(current.crc) : SIDE_W'(current.sync && current_beat == 1) << SIDE_SYNC_BIT;
          beat_last <= current_beat == BEATS - 1;
        end else begin
          beat_valid <= 1'b0;
          beat_data  <= {8{rand32()}};
          beat_side  <= {rand32(), rand32()};
          beat_last  <= 1'b0;
        end
      end

      // Line card
      tready <= !hold_low && below(100) < ready_percent && take_budget != 0;

      // The OM reset began in this cycle. The port keeps the cells in its slots, which leave in
      // order, and loses its contexts and counts.
      if (enabled_before && !rst_n) begin
        for (int c = 0; c < 128; c++) context_valid[c] = 1'b0;
        for (int c = 0; c < 7; c++) want_count[c] = 0;
      end
      enabled_before = rst_n;
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  task automatic access (bit write, int offset, output logic [31:0] data, output bit error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: 16'(offset), wdata: rand32()};
    @(posedge clk);
    reg_req <= '0;
    @(posedge clk);
    if (!reg_rsp.ready) fail("no register answer one cycle after the request");
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic check_counters(string label);
    logic [31:0] value;
    bit error;
    for (int c = 0; c < 7; c++) begin
      access (1'b0, 4 * c, value, error);
      if (error) fail("counter read answered error");
      if (longint'(value) != want_count[c])
        fail($sformatf("%s counter %0d is %0d, expected %0d", label, c, value, want_count[c]));
    end
    access (1'b0, 'h1c, value, error);
    if (error || value != 32'(stall_ref)) fail("status word wrong");
    $display(
        "  %s: sent %0d crc %0d misroute %0d lost %0d reordered %0d stall drops %0d stalls %0d",
        label, want_count[0], want_count[1], want_count[2], want_count[3], want_count[4],
        want_count[5], want_count[6]);
    for (int c = 0; c < 7; c++) begin
      access (1'b1, 4 * c, value, error);
      access (1'b0, 4 * c, value, error);
      if (value != 0) fail("counter not cleared by a write");
      want_count[c] = 0;
    end
  endtask

  function automatic bit idle();
    return send_queue.size() == 0 && current == null && expected.size() == 0;
  endfunction

  task automatic wait_idle(string label, int limit);
    int waited = 0;
    while (!idle() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (16) @(posedge clk);
    if (!idle()) fail($sformatf("%s did not drain, %0d expected left", label, expected.size()));
    else if (!port_idle) fail($sformatf("%s drained but the port is not idle", label));
  endtask

  task automatic set_stall_slots(int slots);
    @(posedge clk);
    while (phase != 2'd3) @(posedge clk);
    ctrl.stall_slots <= 16'(slots);
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------- SECTIONS
  task automatic section_traffic(int cells);
    $display("section traffic");
    set_stall_slots(0);
    ready_percent = 70;
    gap_percent   = 20;
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(5, 5, 2, 20, 0));
    wait_idle("traffic", 100000);
    check_counters("traffic");
  endtask

  task automatic section_faults(int cells);
    $display("section faults");
    set_stall_slots(0);
    ready_percent = 60;
    gap_percent   = 10;
    for (int fault = FAULT_DATA; fault <= FAULT_PORT; fault++) begin
      send_queue.push_back(
          make_cell(make_tag(3, OM_UT, port_bit(), 1'b0, 1'b0, 1'b0, 0, 0), fault_e'(fault)));
    end
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(5, 5, 2, 20, 40));
    wait_idle("faults", 100000);
    if (want_count[CNT_CRC] < 3 || want_count[CNT_MISROUTE] < 2) fail("faults section too thin");
    check_counters("faults");
  endtask

  // Directed stamps on one context, then the same mixed with others
  task automatic section_sequence();
    int stamps[$] = '{65530, 65531, 65534, 65532, 65535, 0, 3, 1, 4, 4};
    $display("section sequence");
    set_stall_slots(0);
    ready_percent = 100;
    gap_percent   = 0;
    foreach (stamps[s]) begin
      send_queue.push_back(
          make_cell(make_tag(40, OM_UT, port_bit(), 1'b1, 1'b0, 1'b0, stamps[s], 0), FAULT_NONE));
    end
    // Epoch change resynchronizes, a late stamp after it counts
    send_queue.push_back(make_cell(
                         make_tag(40, OM_UT, port_bit(), 1'b1, 1'b0, 1'b1, 5000, 0), FAULT_NONE));
    send_queue.push_back(make_cell(
                         make_tag(40, OM_UT, port_bit(), 1'b1, 1'b0, 1'b1, 5001, 0), FAULT_NONE));
    send_queue.push_back(make_cell(
                         make_tag(40, OM_UT, port_bit(), 1'b1, 1'b0, 1'b1, 4990, 0), FAULT_NONE));
    // Multicast stamps are not checked
    send_queue.push_back(make_cell(
                         make_tag(40, OM_UT, port_bit(), 1'b1, 1'b1, 1'b1, 9, 0), FAULT_NONE));
    send_queue.push_back(make_cell(
                         make_tag(40, OM_UT, port_bit(), 1'b1, 1'b0, 1'b1, 5002, 0), FAULT_NONE));
    wait_idle("sequence", 10000);
    // Two gaps of two across the wrap, three late stamps, and one late after the epoch change
    if (want_count[CNT_LOST] != 4 || want_count[CNT_REORDERED] != 4)
      fail($sformatf(
           "directed reference gives lost %0d reordered %0d",
           want_count[CNT_LOST],
           want_count[CNT_REORDERED]
           ));
    check_counters("sequence directed");
    ready_percent = 100;
    for (int c = 0; c < 400; c++) send_queue.push_back(stream_cell(20, 15, 3, 10, 5));
    wait_idle("sequence random", 100000);
    check_counters("sequence random");
  endtask

  // Mostly multicast copies with stamps from anywhere in the range. Their CRC and route are
  // checked, their stamps are not, and the unicast cells between them keep their contexts.
  task automatic section_mcast(int cells);
    $display("section mcast");
    set_stall_slots(0);
    ready_percent = 80;
    gap_percent   = 10;
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(0, 0, 0, 85, 15));
    wait_idle("mcast", 100000);
    if (want_count[CNT_CRC] == 0 || want_count[CNT_MISROUTE] == 0) fail("mcast section too thin");
    check_counters("mcast");
  endtask

  task automatic section_stall(int cells);
    $display("section stall");
    set_stall_slots(3);
    ready_percent = 100;
    gap_percent   = 0;
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(2, 2, 0, 20, 5));
    for (int round = 0; round < 6; round++) begin
      repeat (40 + below(40)) @(posedge clk);
      hold_low = 1'b1;
      // Short holds stay under the limit, long ones declare the stall
      repeat ((round % 2 == 0) ? 8 + below(4) : 40 + below(120)) @(posedge clk);
      hold_low = 1'b0;
    end
    wait_idle("stall", 100000);
    if (want_count[CNT_STALL_EVENT] < 3 || want_count[CNT_STALL_DROP] == 0)
      fail($sformatf(
           "stall section made %0d stalls and %0d drops",
           want_count[CNT_STALL_EVENT],
           want_count[CNT_STALL_DROP]
           ));
    check_counters("stall");
    set_stall_slots(0);
  endtask

  // The limit is lowered below a wait already running: the port is declared in the first
  // phase-0 cycle of the new limit, once for the wait. The first round starts with the limit
  // above the wait, the second with detection off.
  task automatic section_stall_lower();
    int starts[2] = '{40, 0};
    $display("section stall lower");
    ready_percent = 100;
    gap_percent   = 0;
    foreach (starts[round]) begin
      set_stall_slots(starts[round]);
      hold_low = 1'b1;
      send_queue.push_back(stream_cell(0, 0, 0, 0, 0));
      while (stall_timer < 12) @(posedge clk);
      if (stalled) fail($sformatf("stalled after 12 slots with the limit at %0d", starts[round]));
      set_stall_slots(2);
      repeat (4 * 8) @(posedge clk);
      if (!stalled || want_count[CNT_STALL_EVENT] != 1)
        fail($sformatf(
             "limit lowered from %0d to 2 after 12 slots: stalled %0d, %0d declarations",
             starts[round],
             stalled,
             want_count[CNT_STALL_EVENT]
             ));
      // Cells that arrive while stalled are dropped and counted
      for (int c = 0; c < 2; c++) send_queue.push_back(stream_cell(0, 0, 0, 0, 0));
      repeat (40) @(posedge clk);
      check_counters("stall lower, held");
      hold_low = 1'b0;
      wait_idle("stall lower", 10000);
      check_counters("stall lower");
    end
    set_stall_slots(0);
  endtask

  task automatic section_line_rate(int cells);
    longint start;
    longint sent_before;
    $display("section line rate");
    set_stall_slots(0);
    ready_percent = 100;
    gap_percent   = 0;
    sent_before   = want_count[CNT_SENT];
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(0, 0, 0, 0, 0));
    repeat (2) @(posedge clk);
    receive_stalls = 0;
    count_receive_stalls = 1'b1;
    start = cycle;
    while (send_queue.size() > 0) @(posedge clk);
    count_receive_stalls = 1'b0;
    if (receive_stalls != 0) fail($sformatf("line rate lost %0d input cycles", receive_stalls));
    wait_idle("line rate", 10000);
    if (cycle - start > 4 * cells + 40) fail("line rate too slow at the output");
    check_counters("line rate");
  endtask

  // Markers between cells of the same flows: ahead of the expected stamp after a trailing loss,
  // at it, behind it, damaged, multicast or for a context not yet known.
  task automatic section_sync(int cells);
    longint markers = 0;
    $display("section sync");
    set_stall_slots(0);
    ready_percent = 80;
    gap_percent   = 10;
    sync_lost     = 0;
    for (int c = 0; c < cells; c++) begin
      if (below(100) < 35) begin
        int src = below(SOURCES);
        bit cls = below(2) == 1;
        int seq;
        bit mcast = 1'b0;
        fault_e fault = FAULT_NONE;
        int choice = below(10);
        if (choice < 4) next_seq[src][cls] = (next_seq[src][cls] + 1 + below(5)) % SEQ_MOD;
        seq = next_seq[src][cls];
        if (choice == 6) seq = (seq - 1 - below(10) + SEQ_MOD) % SEQ_MOD;
        if (choice == 7) fault = below(2) == 1 ? FAULT_CRC : FAULT_TAG;
        if (choice == 8) mcast = 1'b1;
        if (choice == 9) begin
          epoch_of[src] = !epoch_of[src];
          next_seq[src][cls] = (seq + 1 + below(5)) % SEQ_MOD;
        end
        send_queue.push_back(
            make_marker(
            make_tag(SOURCES * 5 + src, OM_UT, port_bit(), cls, mcast, epoch_of[src], seq, 0), fault
            ));
        markers++;
      end else begin
        send_queue.push_back(stream_cell(10, 5, 0, 10, 5));
      end
    end
    wait_idle("sync", 100000);
    $display("  sync: %0d markers, %0d cells counted lost by markers", markers, sync_lost);
    if (sync_lost == 0) fail("no marker counted a trailing loss");
    check_counters("sync");
  endtask

  task automatic section_reset(int cells);
    $display("section reset");
    set_stall_slots(0);
    ready_percent = 80;
    gap_percent   = 10;
    for (int c = 0; c < cells; c++) send_queue.push_back(stream_cell(5, 5, 2, 20, 5));
    repeat (100 + below(200)) @(negedge clk);
    rst_n = 1'b0;
    keep_rst_n = 1'b0;
    @(negedge clk);
    if (beat_ready || tvalid) fail("transfer possible in reset");
    // The output buffer restarts at a cell boundary with the port
    current = null;
    beat_valid = 1'b0;
    expected.delete();
    expect_beat = 0;
    for (int c = 0; c < 128; c++) context_valid[c] = 1'b0;
    for (int c = 0; c < 7; c++) want_count[c] = 0;
    stall_ref   = 1'b0;
    stall_timer = 0;
    last_wait   = 1'b0;
    repeat (2) @(negedge clk);
    if (beat_ready || tvalid) fail("transfer possible in reset");
    keep_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    wait_idle("reset", 100000);
    check_counters("reset");
  endtask

  // The OM's own reset with the port's line held: the line card takes b beats (0 to 3) of the
  // first of three cells and holds tready low, with the stall limit at 2 (the drain then ends)
  // or 0. The cell on the line must stay through the reset with its beat held and leave whole.
  // The second cell waits in the other slot, is not offered in the reset and leaves next. The
  // third is dropped as stalled or cut by the reset. In half the rounds the line card takes
  // beats again inside the reset. After the reset three new cells follow the kept ones.
  task automatic section_om_reset(int rounds);
    $display("section om reset");
    ready_percent = 100;
    gap_percent   = 0;
    for (int round = 0; round < rounds; round++) begin
      automatic int limit = (round % 8 < 4) ? 2 : 0;
      automatic bit release_inside = (round / 8) % 2 == 1;
      set_stall_slots(limit);
      take_budget = round % 4;
      for (int c = 0; c < 3; c++) send_queue.push_back(stream_cell(0, 0, 0, 10, 0));
      while (!(tvalid && take_budget == 0 && !tready)) @(posedge clk);
      if (limit != 0) while (!stalled) @(posedge clk);
      repeat (20 + below(40)) @(posedge clk);
      @(negedge clk);
      if (expected.size() != 2)
        fail($sformatf("%0d cells held at the OM reset, expected 2", expected.size()));
      rst_n = 1'b0;
      // The output buffer is reset with the port and starts again at a cell boundary.
      current = null;
      beat_valid = 1'b0;
      send_queue.delete();
      repeat (2 + below(4)) @(negedge clk);
      if (release_inside) take_budget = -1;
      repeat (4 + below(8)) @(negedge clk);
      rst_n = 1'b1;
      for (int c = 0; c < 3; c++) send_queue.push_back(stream_cell(0, 0, 0, 10, 0));
      repeat (10 + below(30)) @(negedge clk);
      take_budget = -1;
      wait_idle("om reset", 10000);
      check_counters($sformatf("om reset round %0d", round));
    end
    set_stall_slots(0);
  endtask

  // ---------------------------------------------------------------- MAIN
  initial begin
    automatic int seed = 1;
    automatic string sections = "all";
    automatic int cells = 300;
    automatic string build = "full";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("sections=%s", sections));
    void'($value$plusargs("cells=%d", cells));
    void'($value$plusargs("build=%s", build));
    if (build != BUILD) begin
      wait (0);
    end
    rng_state = 32'h85eb_ca6b ^ seed;
    $display("%s build, port %0d, seed %0d sections %s", BUILD, PORT_UT, seed, sections);

    if (tb_crc32_check_value() != 32'hcbf4_3926) fail("zlib crc32 reference broken");

    ctrl = '0;
    reg_req = '0;
    beat_valid = 1'b0;
    beat_data = '0;
    beat_side = '0;
    beat_last = 1'b0;
    tready = 1'b0;
    current = null;
    stall_ref = 1'b0;
    stall_timer = 0;
    for (int s = 0; s < SOURCES; s++) begin
      next_seq[s][0] = int'(rand32() % SEQ_MOD);
      next_seq[s][1] = int'(rand32() % SEQ_MOD);
      epoch_of[s] = 1'b0;
    end
    for (int c = 0; c < 7; c++) want_count[c] = 0;
    for (int c = 0; c < 128; c++) context_valid[c] = 1'b0;

    repeat (3) @(negedge clk);
    if (beat_ready || tvalid) fail("transfer possible in reset");
    keep_rst_n = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;

    begin
      logic [31:0] value;
      bit error;
      access (1'b0, 'h20, value, error);
      if (!error) fail("unmapped register did not answer error");
    end

    if (sections == "all" || sections == "traffic") section_traffic(cells);
    if (sections == "all" || sections == "faults") section_faults(cells);
    if (sections == "all" || sections == "sequence") section_sequence();
    if (sections == "all" || sections == "mcast") section_mcast(cells);
    if (sections == "all" || sections == "stall") section_stall(cells);
    if (sections == "all" || sections == "stall_lower") section_stall_lower();
    if (sections == "all" || sections == "linerate") section_line_rate(cells);
    if (sections == "all" || sections == "reset") section_reset(cells);
    if (sections == "all" || sections == "sync") section_sync(cells);
    if (sections == "all" || sections == "om_reset") section_om_reset(16);

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
