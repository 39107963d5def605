// Output buffer under full link load against a flow scoreboard, with multicast, xoff, errors and resets.
module tb_output_buffer;
  import rsf_pkg::*;

  localparam rsf_cfg_t CFG = RSF_CFG_FULL;
  localparam int unsigned OM = 5;
  localparam int unsigned K = CFG.modules;
  localparam int unsigned C = CFG.cms;
  localparam int unsigned L = K + C;
  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned CAPACITY = CFG.ob_cells;
  localparam int unsigned ERR_W = MAX_LINKS + 4;
  localparam int unsigned ERR_CORRECTED = MAX_LINKS;
  localparam int unsigned ERR_UNCORRECTABLE = MAX_LINKS + 1;
  localparam int unsigned ERR_FATAL = MAX_LINKS + 2;
  localparam time CLOCK_PERIOD = 10;
  localparam int unsigned FLOWS = MAX_PORTS * MAX_PORTS_PER_MODULE * NUM_CLASSES;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned SEQ_MOD = 1 << SEQ_W;
  localparam int unsigned PAGES = CAPACITY / PAGE_CELLS + 4;
  // A decision for link slot T sees the xoff that the buffer drove in phase 2 of slot T - 6.
  localparam int unsigned XOFF_AGE = 22;
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  // Register offsets
  localparam logic [15:0] REG_WRITTEN = 16'h00;
  localparam logic [15:0] REG_WRONG_OM = 16'h04;
  localparam logic [15:0] REG_PLACEMENT = 16'h08;
  localparam logic [15:0] REG_CORRECTED = 16'h0C;
  localparam logic [15:0] REG_ECC_DROP = 16'h10;
  localparam logic [15:0] REG_PARITY = 16'h14;
  localparam logic [15:0] REG_FREE = 16'h18;
  localparam logic [15:0] REG_QUEUED = 16'h1C;
  localparam logic [15:0] REG_XOFF = 16'h20;
  localparam logic [15:0] REG_ACCOUNTED = 16'h24;
  localparam logic [15:0] REG_TX = 16'h28;
  localparam logic [15:0] REG_MCAST_CELLS = 16'h2C;
  localparam logic [15:0] REG_MCAST_COPIES = 16'h30;
  localparam logic [15:0] REG_MCAST_LOST = 16'h34;
  localparam logic [15:0] REG_MCAST_REORDERED = 16'h38;
  localparam logic [15:0] REG_MCAST_RESYNCS = 16'h3C;
  localparam logic [15:0] REG_CRC = 16'h40;
  localparam logic [15:0] REG_LINK = 16'h80;

  import "DPI-C" function int unsigned tb_cell_crc(
    input bit [SIDE_W-1:0] tag,
    input bit [CELL_W-1:0] cell_bits
  );

  typedef struct {
    rsf_tag_t          tag;
    logic [CELL_W-1:0] data;
    bit                sync;
  } cell_t;

  // ---------------------------------------------------------------- DUT
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] phase;
  rsf_ctrl_t ctrl;
  rsf_link_beat_t links[L];
  logic [NUM_CLASSES-1:0] xoff;
  logic beat_valid[N];
  logic beat_ready[N];
  logic [BEAT_W-1:0] beat_data[N];
  logic [SIDE_W-1:0] beat_side[N];
  logic beat_last[N];
  rsf_reg_req_t reg_req;
  rsf_reg_rsp_t reg_rsp;
  logic [ERR_W-1:0] err;
  logic drained;
  rsf_ram_inject_t ram_inject = '0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  rsf_output_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .om_index_i  (MOD_W'(OM)),
      .ram_inject_i(ram_inject),
      .phase_i     (phase),
      .ctrl_i      (ctrl),
      .link_i      (links),
      .xoff_o      (xoff),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready),
      .beat_data_o (beat_data),
      .beat_side_o (beat_side),
      .beat_last_o (beat_last),
      .reg_req_i   (reg_req),
      .reg_rsp_o   (reg_rsp),
      .err_o       (err),
      .drained_o   (drained)
  );


  // ---------------------------------------------------------------- TEST STATE
  string mode;
  int unsigned seed;
  int unsigned slots;
  int unsigned errors = 0;
  bit sending = 1'b0;
  bit obey_xoff = 1'b1;
  int unsigned load_percent = 100;
  int unsigned error_percent = 0;
  int unsigned slow_port = 0;
  int unsigned slow_percent = 100;
  int unsigned hot_percent = 0;
  int unsigned stop_ports_until = 0;
  int unsigned mcast_percent = 0;  // direct-link cells sent as multicast
  int unsigned sync_percent = 0;  // good direct-link unicast cells sent as sync markers
  longint unsigned markers_sent = 0;
  longint unsigned markers_delivered = 0;
  bit fanout_all = 1'b0;  // every multicast cell to all ports
  bit sparse = 1'b0;  // link 0 only, and its last port joins about once per 2^15 stamps
  bit row_flips = 1'b0;  // random bit flips in bank rows
  bit random_ready = 1'b0;  // every port ready a random share of cycles, redrawn
  int unsigned ready_percent[N];
  int unsigned gap_percent = 0;  // multicast stamps skipped
  int unsigned late_percent = 0;  // multicast stamps repeated from the past
  int unsigned epoch_percent = 0;  // source restarts
  int unsigned side_percent = 0;  // good cells and markers with side bits set on beats 1 and 2

  cell_t expected[FLOWS][$];
  logic [SEQ_W-1:0] next_seq[FLOWS];
  longint unsigned sent_good = 0;
  longint unsigned delivered = 0;
  longint unsigned lost = 0;
  longint unsigned expect_crc[L];
  longint unsigned expect_link[L];
  longint unsigned expect_wrong = 0;
  longint unsigned seen_link_pulses[L];
  longint unsigned seen_corrected_pulses = 0;
  longint unsigned seen_uncorrectable_pulses = 0;
  longint unsigned seen_fatal_pulses = 0;
  longint unsigned xoff_slots = 0;
  longint unsigned slot_delivered = 0;
  longint unsigned busy_slots = 0;
  longint unsigned busy_delivered = 0;
  longint unsigned flips_single = 0;
  longint unsigned flips_double = 0;
  longint unsigned sent_rows = 0;
  longint unsigned expect_parity = 0;
  longint unsigned mcast_before_freeze = 0;
  longint unsigned copies_before_freeze = 0;

  // Multicast stamps per source port and class, and the order model of the OM input
  logic [SEQ_W-1:0] mcast_seq[MAX_PORTS][NUM_CLASSES];
  logic [EPOCH_W-1:0] mcast_epoch[MAX_PORTS];
  bit order_valid[MAX_PORTS][NUM_CLASSES];
  logic [EPOCH_W-1:0] order_epoch[MAX_PORTS][NUM_CLASSES];
  logic [SEQ_W-1:0] order_expected[MAX_PORTS][NUM_CLASSES];
  longint unsigned expect_mcast_cells = 0;
  longint unsigned expect_mcast_copies = 0;
  longint unsigned expect_mcast_lost = 0;
  longint unsigned expect_mcast_reordered = 0;
  longint unsigned expect_mcast_resyncs = 0;
  int unsigned sparse_since = 0;
  int unsigned sparse_far = 0;  // sparse copies more than 2^15 stamps after the previous one
  logic [NUM_CLASSES-1:0] xoff_history[HISTORY];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %0t %s", $time, message);
  endtask

  function automatic int unsigned flow_of(input rsf_tag_t tag, input int unsigned port);
    return (32'(tag.src_port) * MAX_PORTS_PER_MODULE + port) * NUM_CLASSES + 32'(tag.cls);
  endfunction

  function automatic int unsigned port_of(input rsf_tag_t tag);
    for (int p = 0; p < N; p++) if (tag.dest_ports[p]) return p;
    return 0;
  endfunction

  // Stamp check of a good multicast cell at the OM input, per source port and class.
  function automatic void order_model(input rsf_tag_t tag);
    int unsigned src = 32'(tag.src_port);
    int unsigned cls = 32'(tag.cls);
    int unsigned distance;
    if (!order_valid[src][cls] || order_epoch[src][cls] != tag.epoch) begin
      if (order_valid[src][cls]) expect_mcast_resyncs++;
      order_valid[src][cls] = 1'b1;
      order_epoch[src][cls] = tag.epoch;
      order_expected[src][cls] = tag.seq + 1'b1;
      return;
    end
    distance = (32'(tag.seq) + SEQ_MOD - 32'(order_expected[src][cls])) % SEQ_MOD;
    if (distance >= SEQ_MOD / 2) begin
      expect_mcast_reordered++;
      return;
    end
    expect_mcast_lost += distance;
    order_expected[src][cls] = tag.seq + 1'b1;
  endfunction

  function automatic logic [N-1:0] pick_ports();
    logic [N-1:0] ports;
    int unsigned fanout;
    if (fanout_all) return '1;
    if (sparse) begin
      ports = N'($urandom_range(1, (1 << (N - 1)) - 1));
      sparse_since++;
      if (sparse_since > 33000 + $urandom_range(0, 500)) begin
        ports[N-1] = 1'b1;
        sparse_far++;
        sparse_since = 0;
      end
      return ports;
    end
    fanout = $urandom_range(1, N);
    ports  = '0;
    while ($countones(ports) < fanout) ports[$urandom_range(0, N - 1)] = 1'b1;
    return ports;
  endfunction

  // Stamp of the next multicast cell of a source, with skips, late repeats and restarts.
  function automatic logic [SEQ_W-1:0] next_mcast_seq(input int unsigned src, input int unsigned cls);
    logic [SEQ_W-1:0] seq;
    if (epoch_percent != 0 && $urandom_range(0, 999) < epoch_percent) begin
      mcast_epoch[src] = mcast_epoch[src] + 1'b1;
      mcast_seq[src][cls] = SEQ_W'($urandom);
    end
    if (late_percent != 0 && $urandom_range(0, 999) < late_percent) begin
      return mcast_seq[src][cls] - SEQ_W'($urandom_range(1, 12));
    end
    if (gap_percent != 0 && $urandom_range(0, 999) < gap_percent) begin
      mcast_seq[src][cls] = mcast_seq[src][cls] + SEQ_W'($urandom_range(1, 6));
    end
    seq = mcast_seq[src][cls];
    mcast_seq[src][cls] = seq + 1'b1;
    return seq;
  endfunction

  // Drained never shows while a cell beat arrives or the cycle after.
  // The bench drives the links on the same edge, so a beat is taken as seen once it was on the
  // links at two samples in a row.
  bit link_busy_q = 1'b0;
  bit link_busy_qq = 1'b0;
  int unsigned drained_busy = 0;

  always @(posedge clk) begin
    automatic bit busy = 1'b0;
    for (int l = 0; l < L; l++) if (links[l].kind != LINK_IDLE) busy = 1'b1;
    if (rst_n && drained && link_busy_q && link_busy_qq && !u_dut.frozen_q) drained_busy++;
    link_busy_qq <= link_busy_q;
    link_busy_q  <= busy;
  end

  // ---------------------------------------------------------------- SOURCE
  rsf_link_beat_t plan[L][BEATS];
  int unsigned cycle;

  function automatic void build_cell(input rsf_tag_t tag, output rsf_link_beat_t beats[BEATS],
                                     output logic [CELL_W-1:0] data);
    for (int w = 0; w < CELL_W / 32; w++) data[32*w+:32] = $urandom;
    for (int b = 0; b < BEATS; b++) begin
      beats[b].kind = LINK_CELL;
      beats[b].data = data[BEAT_W*b+:BEAT_W];
      beats[b].side = '0;
    end
    beats[0].side = tag;
    beats[BEATS-1].side[31:0] = tb_cell_crc(tag, data);
  endfunction

  // A sync marker carries the next stamp of its flow, idle data and the CRC over both.
  function automatic void build_marker(input rsf_tag_t tag, output rsf_link_beat_t beats[BEATS],
                                       output logic [CELL_W-1:0] data);
    data = {BEATS{IDLE_DATA}};
    for (int b = 0; b < BEATS; b++) begin
      beats[b].kind = LINK_SYNC;
      beats[b].data = IDLE_DATA;
      beats[b].side = '0;
    end
    beats[0].side = tag;
    beats[BEATS-1].side[31:0] = tb_cell_crc(tag, data);
  endfunction

  function automatic int unsigned pick_port();
    if (hot_percent != 0 && $urandom_range(0, 99) < hot_percent) return slow_port;
    return $urandom_range(0, N - 1);
  endfunction

  // A multicast copy on direct link l. A faulty copy still takes its stamp, so the next good one
  // shows the gap.
  task automatic make_mcast(input int unsigned l, input rsf_tag_t unicast_tag,
                            input int unsigned fault);
    rsf_tag_t tag;
    logic [CELL_W-1:0] data;
    int unsigned src;
    tag = unicast_tag;
    if (sparse) begin
      tag.src_port = PORT_W'(l * N);
      tag.cls = 1'b0;
    end
    src = 32'(tag.src_port);
    tag.mcast = 1'b1;
    tag.dest_ports = 8'(pick_ports());
    tag.group = GROUP_W'($urandom);
    tag.seq = next_mcast_seq(src, 32'(tag.cls));
    tag.epoch = mcast_epoch[src];
    if (fault == 2) begin
      tag.dest_om = MOD_W'(OM + 1);
      expect_wrong++;
    end else if (fault == 3) begin
      // Copy of another IM's source on this direct link
      tag.src_port = PORT_W'(((l + 1) % K) * N + $urandom_range(0, N - 1));
      expect_wrong++;
    end
    build_cell(tag, plan[l], data);
    if (fault == 1) begin
      int unsigned beat = $urandom_range(0, BEATS - 1);
      int unsigned bit_index = $urandom_range(0, BEAT_W - 1);
      plan[l][beat].data[bit_index] ^= 1'b1;
      expect_crc[l]++;
    end
    if (fault >= 1 && fault <= 3) return;
    order_model(tag);
    expect_mcast_cells++;
    expect_mcast_copies += $countones(tag.dest_ports);
    sent_rows++;
    for (int p = 0; p < N; p++) begin
      if (tag.dest_ports[p]) begin
        expected[flow_of(tag, p)].push_back('{tag: tag, data: data, sync: 1'b0});
        sent_good++;
      end
    end
  endtask

  // ---------------------------------------------------------------- SIDE ERRORS
  localparam int unsigned SIDE_BITS[3] = '{0, SIDE_W / 2, SIDE_W - 1};

  typedef struct {
    int unsigned link;
    logic [BEATS-1:0] beats;  // beats with the side bit set
    int unsigned bit_index;
    bit marker;
  } side_case_t;

  side_case_t side_request;
  bit side_pending = 1'b0;
  longint unsigned side_hits = 0;
  longint unsigned seen_spare_pulses = 0;

  function automatic void set_side(input int unsigned l, input logic [BEATS-1:0] beats,
                                   input int unsigned bit_index);
    for (int b = 0; b < BEATS; b++) begin
      if (beats[b]) begin
        plan[l][b].side[bit_index] ^= 1'b1;
        expect_link[l]++;
        side_hits++;
      end
    end
  endfunction

  // Beat 1, beat 2 or both of a good cell or marker get one random side bit.
  function automatic void random_side(input int unsigned l);
    if (side_percent == 0 || $urandom_range(0, 99) >= side_percent) return;
    set_side(l, BEATS'($urandom_range(1, 3) << 1), $urandom_range(0, SIDE_W - 1));
  endfunction

  // The requested case alone on its link, a unicast cell or a marker that the buffer must deliver.
  function automatic void send_side_case();
    int unsigned l = side_request.link;
    int unsigned flow;
    rsf_tag_t tag;
    logic [CELL_W-1:0] data;
    tag = '0;
    tag.src_port = PORT_W'(((l < K) ? l : $urandom_range(0, K - 1)) * N + $urandom_range(0, N - 1));
    tag.dest_om = MOD_W'(OM);
    tag.dest_ports = 8'(1) << $urandom_range(0, N - 1);
    tag.cls = 1'($urandom_range(0, 1));
    flow = flow_of(tag, port_of(tag));
    tag.seq = next_seq[flow];
    if (side_request.marker) begin
      build_marker(tag, plan[l], data);
      markers_sent++;
    end else begin
      build_cell(tag, plan[l], data);
      next_seq[flow]++;
    end
    expected[flow].push_back('{tag: tag, data: data, sync: side_request.marker});
    sent_good++;
    sent_rows++;
    set_side(l, side_request.beats, side_request.bit_index);
    side_pending = 1'b0;
  endfunction

  // One slot of arrivals: a cell per direct link and a bulk run from one IM on the CM links.
  task automatic make_slot(input int unsigned slot);
    logic [NUM_CLASSES-1:0] seen_xoff;
    int unsigned bulk_im;
    seen_xoff = '0;
    if (obey_xoff && slot * SLOT_CYCLES >= XOFF_AGE) begin
      seen_xoff = xoff_history[(slot*SLOT_CYCLES-XOFF_AGE)%HISTORY];
    end
    if (seen_xoff != '0) xoff_slots++;
    bulk_im = $urandom_range(0, K - 1);
    for (int l = 0; l < L; l++) begin
      int unsigned im;
      int unsigned cls;
      int unsigned fault;
      bit as_marker;
      rsf_tag_t tag;
      logic [CELL_W-1:0] data;
      for (int b = 0; b < BEATS; b++) plan[l][b] = IDLE_BEAT;
      if (side_pending && l == side_request.link) begin
        send_side_case();
        continue;
      end
      if (sparse && l != 0) continue;
      im  = (l < K) ? l : bulk_im;
      cls = $urandom_range(0, 1);
      if (seen_xoff[cls]) cls = 1 - cls;
      fault = (sending && error_percent != 0 && $urandom_range(0, 99) < error_percent) ?
          $urandom_range(1, 5) : 0;
      if (!sending || seen_xoff[cls] || $urandom_range(0, 99) >= load_percent) begin
        // Damaged idles on links that carry no cell
        if (fault == 4) begin
          int unsigned beat = $urandom_range(0, BEATS - 1);
          int unsigned bit_index = $urandom_range(0, BEAT_W - 1);
          plan[l][beat].data[bit_index] ^= 1'b1;
          expect_link[l]++;
        end else if (fault == 5) begin
          int unsigned beat = $urandom_range(0, BEATS - 1);
          bit sync_kind = $urandom_range(0, 1) == 1;
          plan[l][beat].kind = sync_kind ? LINK_SYNC : 2'b00;
          // On a direct link that beat 0 starts a marker, so its three idle beats are the errors
          // and the marker is dropped as broken.
          if (sync_kind && beat == 0 && l < K) begin
            expect_link[l] += BEATS - 1;
            expect_crc[l]++;
          end else begin
            expect_link[l]++;
          end
        end
        continue;
      end
      tag = '0;
      tag.src_port = PORT_W'(im * N + $urandom_range(0, N - 1));
      tag.dest_om = MOD_W'(OM);
      tag.dest_ports = 8'(1) << pick_port();
      tag.cls = 1'(cls);
      if (l < K && mcast_percent != 0 && $urandom_range(0, 99) < mcast_percent) begin
        make_mcast(l, tag, fault);
        if (fault == 0) random_side(l);
        continue;
      end
      as_marker = fault == 0 && l < K && sync_percent != 0 && $urandom_range(0, 99) < sync_percent;
      if (fault == 2) begin
        // Wrong OM, correct CRC
        tag.dest_om = MOD_W'(OM + 1);
        build_cell(tag, plan[l], data);
        expect_wrong++;
      end else if (fault == 3) begin
        // Unicast with two local ports, or a multicast copy on a CM link
        tag.dest_ports = 8'b0001_0001 << $urandom_range(0, 3);
        if (l >= K && mcast_percent != 0 && $urandom_range(0, 1) == 1) tag.mcast = 1'b1;
        build_cell(tag, plan[l], data);
        expect_wrong++;
      end else if (as_marker) begin
        int unsigned flow = flow_of(tag, port_of(tag));
        tag.seq = next_seq[flow];
        build_marker(tag, plan[l], data);
        expected[flow].push_back('{tag: tag, data: data, sync: 1'b1});
        markers_sent++;
        sent_good++;
        sent_rows++;
      end else begin
        int unsigned flow = flow_of(tag, port_of(tag));
        tag.seq = next_seq[flow];
        build_cell(tag, plan[l], data);
        if (fault == 1) begin
          int unsigned beat = $urandom_range(0, BEATS - 1);
          int unsigned bit_index = $urandom_range(0, BEAT_W - 1);
          plan[l][beat].data[bit_index] ^= 1'b1;
          expect_crc[l]++;
        end else begin
          next_seq[flow]++;
          expected[flow].push_back('{tag: tag, data: data, sync: 1'b0});
          sent_good++;
          sent_rows++;
        end
      end
      if (fault == 0) random_side(l);
    end
  endtask

  // Every always block that draws has a generator of its own. With +seed_traffic each is seeded
  // from +seed on its first edge, after the initial block has read the plusargs. Without it the
  // traffic is the same for every seed, as the lines written before the option expect.
  bit seed_traffic;
  bit links_seeded = 1'b0;
  bit ports_seeded = 1'b0;

  // Beat b of slot T's arrivals is on the links in cycle 4T + b + 2.
  always @(posedge clk) begin
    if (seed_traffic && !links_seeded) begin
      process::self().srandom(seed + 1);
      links_seeded = 1'b1;
    end
    if (!rst_n) begin
      cycle = 0;
      phase <= '0;
      for (int l = 0; l < L; l++) links[l] <= IDLE_BEAT;
      for (int h = 0; h < HISTORY; h++) xoff_history[h] = '0;
    end else begin
      xoff_history[cycle%HISTORY] = xoff;
      for (int l = 0; l < L; l++) begin
        if (err[l]) seen_link_pulses[l]++;
      end
      if (err[ERR_CORRECTED]) seen_corrected_pulses++;
      if (err[ERR_UNCORRECTABLE]) seen_uncorrectable_pulses++;
      if (err[ERR_FATAL]) seen_fatal_pulses++;
      for (int b = L; b < ERR_W; b++) begin
        if (b != ERR_CORRECTED && b != ERR_UNCORRECTABLE && b != ERR_FATAL && err[b])
          seen_spare_pulses++;
      end
      cycle++;
      phase <= 2'(cycle % SLOT_CYCLES);
      if (cycle >= 2 && (cycle - 2) % SLOT_CYCLES == 0) make_slot((cycle - 2) / SLOT_CYCLES);
      for (int l = 0; l < L; l++) begin
        links[l] <= (cycle >= 2) ? plan[l][(cycle-2)%SLOT_CYCLES] : IDLE_BEAT;
      end
    end
  end

  // ---------------------------------------------------------------- EGRESS AND SCOREBOARD
  logic [BEATS-1:0][BEAT_W-1:0] rx_data[N];
  logic [SIDE_W-1:0] rx_tag[N];
  bit rx_sync[N];
  int unsigned rx_beat[N];

  int unsigned reset_cycles = 0;

  // Outputs are checked from the second cycle of a reset, once the reset has reached every flop.
  always @(posedge clk) begin
    if (seed_traffic && !ports_seeded) begin
      process::self().srandom(seed + 2);
      ports_seeded = 1'b1;
    end
    if (!rst_n) begin
      reset_cycles++;
      for (int p = 0; p < N; p++) begin
        rx_beat[p] = 0;
        beat_ready[p] <= 1'b0;
        if (reset_cycles > 1 && beat_valid[p]) fail($sformatf("port %0d valid in reset", p));
      end
    end else begin
      reset_cycles = 0;
      for (int p = 0; p < N; p++) begin
        if (beat_valid[p] && beat_ready[p]) begin
          int unsigned b;
          b = rx_beat[p];
          rx_data[p][b] = beat_data[p];
          if (b == 0) rx_tag[p] = beat_side[p];
          if (beat_last[p] != (b == BEATS - 1)) fail($sformatf("port %0d last on beat %0d", p, b));
          if (b == 1) rx_sync[p] = beat_side[p][SIDE_SYNC_BIT];
          if (b == 1 && (beat_side[p] & ~(SIDE_W'(1) << SIDE_SYNC_BIT)) != '0)
            fail($sformatf("port %0d side", p));
          if (b == 2 && beat_side[p] != '0) fail($sformatf("port %0d side", p));
          if (b == BEATS - 1) begin
            check_cell(p, rx_tag[p], rx_data[p], beat_side[p][31:0], rx_sync[p]);
            rx_beat[p] = 0;
          end else begin
            rx_beat[p] = b + 1;
          end
        end
        if (cycle < stop_ports_until) beat_ready[p] <= 1'b0;
        else if (random_ready) beat_ready[p] <= $urandom_range(0, 99) < ready_percent[p];
        else if (p == slow_port) beat_ready[p] <= $urandom_range(0, 99) < slow_percent;
        else beat_ready[p] <= 1'b1;
      end
      if (cycle % (250 * SLOT_CYCLES) == 0) begin
        for (int p = 0; p < N; p++) ready_percent[p] = $urandom_range(10, 100);
      end
      if (cycle % SLOT_CYCLES == 0) begin
        if (busy_check()) begin
          busy_slots++;
          busy_delivered += slot_delivered;
        end
        slot_delivered = 0;
      end
    end
  end

  // A slot counts as busy when every port has at least twelve cells waiting for it, so a few of
  // them are certain to be queued in the buffer.
  function automatic bit busy_check();
    for (int p = 0; p < N; p++) begin
      int unsigned waiting = 0;
      for (int s = 0; s < MAX_PORTS && waiting < 12; s++) begin
        for (int c = 0; c < NUM_CLASSES; c++)
        waiting += expected[(s*MAX_PORTS_PER_MODULE+p)*2+c].size();
      end
      if (waiting < 12 || p == slow_port && slow_percent < 100) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int unsigned most_waiting();
    int unsigned most = 0;
    for (int p = 0; p < N; p++) begin
      int unsigned waiting = 0;
      for (int s = 0; s < MAX_PORTS; s++) begin
        for (int c = 0; c < NUM_CLASSES; c++)
        waiting += expected[(s*MAX_PORTS_PER_MODULE+p)*NUM_CLASSES+c].size();
      end
      if (waiting > most) most = waiting;
    end
    return most;
  endfunction

  // Cells of a flow arrive in order. A cell may be missing only where the design counts a drop,
  // which the final count comparison settles.
  task automatic check_cell(input int unsigned port, input rsf_tag_t tag,
                            input logic [BEATS-1:0][BEAT_W-1:0] data, input logic [31:0] crc,
                            input bit sync);
    int unsigned flow;
    int unsigned skipped = 0;
    if (tag.mcast ? !tag.dest_ports[port] : tag.dest_ports != 8'(1) << port) begin
      fail($sformatf("port %0d got a cell for ports %b", port, tag.dest_ports));
      return;
    end
    flow = flow_of(tag, port);
    // Unicast and multicast stamps are separate sequences in one flow, and a marker shares its
    // stamp with the cell after it.
    while (expected[flow].size() != 0 && (expected[flow][0].tag.seq != tag.seq
                                          || expected[flow][0].tag.mcast != tag.mcast
                                          || expected[flow][0].sync != sync)) begin
      void'(expected[flow].pop_front());
      skipped++;
    end
    if (expected[flow].size() == 0) begin
      fail($sformatf(
           "port %0d unexpected cell src %0d cls %0d seq %0d", port, tag.src_port, tag.cls, tag.seq
           ));
      return;
    end
    if (expected[flow][0].data != data || expected[flow][0].tag != tag) begin
      fail($sformatf("port %0d cell src %0d seq %0d data mismatch", port, tag.src_port, tag.seq));
    end
    if (crc != tb_cell_crc(tag, data)) fail($sformatf("port %0d CRC side wrong", port));
    if (sync) markers_delivered++;
    void'(expected[flow].pop_front());
    lost += skipped;
    delivered++;
    slot_delivered++;
  endtask

  // ---------------------------------------------------------------- PAGES
  // Each queue writes at most two pages a slot, and holds the pages of its cells plus its tail
  // page and the page taken ahead for it.
  int unsigned most_page_writes = 0;
  int unsigned most_pages = 0;

  for (genvar p = 0; p < N; p++) begin : g_page_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_page_class
      int unsigned writes_this_slot = 0;

      always @(posedge clk) begin
        if (rst_n) begin
          int unsigned held;
          int unsigned cells;
          held  = PAGES - 32'(u_dut.g_port_queues[p].g_class[c].u_queue.u_free_pages.count_o);
          cells = 32'(u_dut.g_port_queues[p].g_class[c].u_queue.count_o);
          if (held < cells / PAGE_CELLS + 2 || held > (cells + PAGE_CELLS - 1) / PAGE_CELLS + 2) begin
            fail($sformatf("queue %0d.%0d holds %0d pages for %0d cells", p, c, held, cells));
          end
          if (held > most_pages) most_pages = held;
          if (u_dut.g_port_queues[p].g_class[c].u_queue.complete) writes_this_slot++;
          if (phase == 2'd3) begin
            if (writes_this_slot > 2) begin
              fail($sformatf("queue %0d.%0d wrote %0d pages in a slot", p, c, writes_this_slot));
            end
            if (writes_this_slot > most_page_writes) most_page_writes = writes_this_slot;
            writes_this_slot = 0;
          end
        end else begin
          writes_this_slot = 0;
        end
      end
    end
  end

  // ---------------------------------------------------------------- RAM INJECTION
  longint unsigned injected_single = 0;
  longint unsigned injected_double = 0;

  task automatic inject(input bit single, input bit double, input bit pointer);
    @(posedge clk);
    ram_inject <= '{row_single: single, row_double: double, pointer: pointer};
    @(posedge clk);
    ram_inject <= '0;
    if (single) injected_single++;
    if (double) injected_double++;
  endtask

  // ---------------------------------------------------------------- ECC INJECTION
  event flip_now;
  int unsigned flip_bank;
  int unsigned flip_row;
  logic [ROW_W-1:0] flip_mask;

  for (genvar g = 0; g < N; g++) begin : g_flip_group
    for (genvar b = 0; b < BANKS_PER_GROUP; b++) begin : g_flip_bank
      always @(flip_now) begin
        if (flip_bank == g * BANKS_PER_GROUP + b) begin
          u_dut.g_group[g].g_bank[b].u_bank.g_flops.memory_q[flip_row] ^= flip_mask;
        end
      end
    end
  end

  // Flip bits in random bank rows. A flip in a free row is overwritten before it is read.
  // A row is flipped at most once in a run, because a second flip of a word still held could
  // take it past the two bits that SECDED is specified for. The draws stay as they were.
  bit row_flipped[N*BANKS_PER_GROUP][CAPACITY/N];

  task automatic flip_random_row(input bit two_bits);
    int unsigned group = $urandom_range(0, N - 1);
    int unsigned bank = $urandom_range(0, BANKS_PER_GROUP - 1);
    int unsigned row = $urandom_range(0, CAPACITY / N - 1);
    int unsigned first = $urandom_range(0, ROW_W - 1);
    int unsigned second = (first + $urandom_range(1, ROW_W - 1)) % ROW_W;
    logic [ROW_W-1:0] mask;
    if (row_flipped[group*BANKS_PER_GROUP+bank][row]) return;
    row_flipped[group*BANKS_PER_GROUP+bank][row] = 1'b1;
    mask = '0;
    mask[first] = 1'b1;
    if (two_bits) mask[second] = 1'b1;
    flip_bank = group * BANKS_PER_GROUP + bank;
    flip_row  = row;
    flip_mask = mask;
    ->flip_now;
    if (two_bits) flips_double++;
    else flips_single++;
  endtask

  // ---------------------------------------------------------------- REGISTERS
  bit reg_busy = 1'b0;

  task automatic reg_access(input logic write, input logic [15:0] addr, output logic [31:0] data,
                            output logic error);
    wait (!reg_busy);
    reg_busy = 1'b1;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: 32'hdead};
    @(posedge clk);
    reg_req <= '0;
    #1;
    if (!reg_rsp.ready) fail($sformatf("no ready for %h", addr));
    data = reg_rsp.rdata;
    error = reg_rsp.error;
    reg_busy = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input longint unsigned value,
                            input string name);
    logic [31:0] data;
    logic error;
    reg_access(1'b0, addr, data, error);
    if (error || 64'(data) != value) begin
      fail($sformatf("%s read %0d (error %b), expected %0d", name, data, error, value));
    end
  endtask

  // Rows are conserved at every slot boundary while traffic runs.
  bit watch_rows = 1'b0;
  longint unsigned conservation_reads = 0;

  initial begin
    logic [31:0] data;
    logic error;
    forever begin
      repeat (37 * SLOT_CYCLES) @(posedge clk);
      if (watch_rows && rst_n) begin
        reg_access(1'b0, REG_ACCOUNTED, data, error);
        if (rst_n && (error || data != CAPACITY)) begin
          fail($sformatf("rows accounted %0d", data));
        end
        conservation_reads++;
      end
    end
  end

  // ---------------------------------------------------------------- HEADROOM
  // With every port stopped the free rows only fall, so the rows taken after xoff rises are the
  // cells that were already committed when it rose.
  localparam int unsigned HEADROOM_CELLS = 9 * L;
  int unsigned free_at_xoff = 0;
  int unsigned min_free = CAPACITY;
  bit xoff_seen_before = 1'b0;

  always @(posedge clk) begin
    if (rst_n && mode == "headroom") begin
      if (xoff != '0 && !xoff_seen_before) free_at_xoff = 32'(u_dut.free_rows);
      if (xoff != '0) xoff_seen_before = 1'b1;
      if (32'(u_dut.free_rows) < min_free) min_free = 32'(u_dut.free_rows);
    end
  end

  // ---------------------------------------------------------------- SEQUENCE
  task automatic clear_model();
    for (int f = 0; f < FLOWS; f++) expected[f].delete();
    for (int l = 0; l < L; l++) begin
      expect_crc[l] = 0;
      expect_link[l] = 0;
      seen_link_pulses[l] = 0;
    end
    seen_corrected_pulses = 0;
    seen_uncorrectable_pulses = 0;
    seen_fatal_pulses = 0;
    expect_wrong = 0;
    sent_good = 0;
    sent_rows = 0;
    delivered = 0;
    lost = 0;
    for (int s = 0; s < MAX_PORTS; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) order_valid[s][c] = 1'b0;
    end
    expect_mcast_cells = 0;
    expect_mcast_copies = 0;
    expect_mcast_lost = 0;
    expect_mcast_reordered = 0;
    expect_mcast_resyncs = 0;
  endtask

  task automatic run_slots(input int unsigned count);
    int unsigned start = cycle;
    while (cycle < start + count * SLOT_CYCLES) begin
      @(posedge clk);
      if (row_flips && $urandom_range(0, 999) < 5) flip_random_row($urandom_range(0, 1));
    end
  endtask

  task automatic drain();
    int unsigned waited = 0;
    sending = 1'b0;
    stop_ports_until = 0;
    slow_percent = 100;
    while (waited < 20000) begin
      int unsigned left = 0;
      @(posedge clk);
      waited++;
      if (waited % 64 == 0) begin
        for (int f = 0; f < FLOWS; f++) left += expected[f].size();
        if (left == 0 || (lost != 0 || error_percent != 0) && waited > 6000) break;
      end
    end
    repeat (100) @(posedge clk);
  endtask

  // The model forgets what the buffer held while the reset is applied.
  task automatic reset_pulse();
    #2 rst_n = 1'b0;
    clear_model();
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
  endtask

  // One side case on idle links: exactly its own link error count and pulse, nothing else, and
  // the cell or marker delivered intact.
  task automatic run_side_case(input side_case_t hit);
    automatic int unsigned errors_before = errors;
    automatic int unsigned waited = 0;
    automatic longint unsigned left = 1;
    logic [31:0] data;
    logic error;
    side_request = hit;
    side_pending = 1'b1;
    wait (!side_pending);
    while (left != 0 && waited < 50 * SLOT_CYCLES) begin
      @(posedge clk);
      waited++;
      left = 0;
      for (int f = 0; f < FLOWS; f++) left += expected[f].size();
    end
    run_slots(2);

    if (left != 0 || lost != 0) fail($sformatf("%0d left and %0d lost", left, lost));
    for (int l = 0; l < L; l++) begin
      expect_reg(REG_LINK + 16'(4 * l), expect_link[l], $sformatf("link errors link %0d", l));
      expect_reg(REG_CRC + 16'(4 * l), 0, $sformatf("CRC drops link %0d", l));
      if (seen_link_pulses[l] != expect_link[l]) begin
        fail($sformatf(
             "link %0d pulses %0d, expected %0d", l, seen_link_pulses[l], expect_link[l]));
      end
    end
    expect_reg(REG_WRONG_OM, 0, "wrong OM drops");
    expect_reg(REG_PLACEMENT, 0, "placement drops");
    if (seen_corrected_pulses + seen_uncorrectable_pulses + seen_fatal_pulses
        + seen_spare_pulses != 0) begin
      fail("err_o pulse outside the link bits");
    end
    if (errors != errors_before) begin
      fail($sformatf("side case link %0d beats %b bit %0d marker %b", hit.link, hit.beats,
                     hit.bit_index, hit.marker));
    end

    // Clear so the next case starts from zero
    for (int l = 0; l < L; l++) begin
      reg_access(1'b1, REG_LINK + 16'(4 * l), data, error);
      reg_access(1'b1, REG_CRC + 16'(4 * l), data, error);
      expect_link[l] = 0;
      seen_link_pulses[l] = 0;
    end
  endtask

  task automatic final_checks(input bit exact);
    longint unsigned left = 0;
    for (int f = 0; f < FLOWS; f++) left += expected[f].size();
    $display("sent %0d delivered %0d lost %0d left %0d xoff slots %0d", sent_good, delivered, lost,
             left, xoff_slots);
    lost += left;
    if (exact && lost != 0) fail($sformatf("%0d cells lost", lost));
    if (expect_parity == 0) begin
      expect_reg(REG_QUEUED, 0, "queued cells");
      expect_reg(REG_FREE, CAPACITY, "free rows");
      expect_reg(REG_ACCOUNTED, CAPACITY, "rows accounted");
    end
    expect_reg(REG_TX, 0, "transmit cells");
    if (left == 0 && !drained) fail("drained low with nothing left in the buffer");
    if (drained_busy != 0) fail($sformatf("drained high in %0d cycles after a cell beat", drained_busy));
    expect_reg(REG_WRONG_OM, expect_wrong, "wrong OM drops");
    expect_reg(REG_PARITY, expect_parity, "parity errors");
    if (seen_fatal_pulses != expect_parity) fail($sformatf("%0d fatal pulses", seen_fatal_pulses));
    expect_reg(REG_MCAST_CELLS, expect_mcast_cells, "multicast cells");
    expect_reg(REG_MCAST_COPIES, expect_mcast_copies, "multicast copies");
    expect_reg(REG_MCAST_LOST, expect_mcast_lost, "multicast lost");
    expect_reg(REG_MCAST_REORDERED, expect_mcast_reordered, "multicast reordered");
    expect_reg(REG_MCAST_RESYNCS, expect_mcast_resyncs, "multicast resyncs");
    for (int l = 0; l < L; l++) begin
      expect_reg(REG_CRC + 16'(4 * l), expect_crc[l], $sformatf("CRC drops link %0d", l));
      expect_reg(REG_LINK + 16'(4 * l), expect_link[l], $sformatf("link errors link %0d", l));
      // A link error and a CRC drop of one link in one cycle share a pulse.
      if (seen_link_pulses[l] > expect_link[l] + expect_crc[l]
          || seen_link_pulses[l] < expect_link[l] || seen_link_pulses[l] < expect_crc[l]) begin
        fail($sformatf(
             "link %0d pulses %0d, expected %0d link errors and %0d CRC drops",
             l,
             seen_link_pulses[l],
             expect_link[l],
             expect_crc[l]
             ));
      end
    end
  endtask

  initial begin
    logic [31:0] data;
    logic error;
    longint unsigned written;
    int unsigned freeze_limit;
    int unsigned freeze_slots;
    longint unsigned rows_before;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_traffic = $test$plusargs("seed_traffic");
    if (!$value$plusargs("slots=%d", slots)) slots = 3000;
    if (!$value$plusargs("mode=%s", mode)) mode = "full";
    process::self().srandom(seed);
    $display("mode %s seed %0d slots %0d", mode, seed, slots);
    reg_req = '0;
    ctrl = '0;
    ctrl.ob_xoff_on = 12'd1800;
    ctrl.ob_xoff_off = 12'd1500;
    ctrl.ob_port_xoff_on = 12'd1700;
    for (int f = 0; f < FLOWS; f++) next_seq[f] = '0;
    for (int s = 0; s < MAX_PORTS; s++) begin
      mcast_epoch[s] = EPOCH_W'($urandom);
      for (int c = 0; c < NUM_CLASSES; c++) mcast_seq[s][c] = SEQ_W'($urandom);
    end
    for (int p = 0; p < N; p++) ready_percent[p] = 100;
    clear_model();
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    expect_reg(REG_FREE, CAPACITY, "free rows after reset");

    case (mode)
      "full": begin
        // Sustained rates from empty, then xoff cycles, a reset in mid-traffic and a clean run.
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots / 3);
        $display("busy slots %0d, cells per busy slot %0.3f", busy_slots,
                 real'(busy_delivered) / real'(busy_slots));
        if (busy_slots < 100) fail("too few busy slots");
        if (busy_delivered * 1000 < busy_slots * N * 995) fail("reads below eight a slot");
        reset_pulse();
        expect_reg(REG_ACCOUNTED, CAPACITY, "rows after reset");
        expect_reg(REG_FREE, CAPACITY, "free rows after reset");
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        if (xoff_slots == 0) fail("xoff never seen");
      end
      "headroom": begin
        // Only the buffer's own reserve raises xoff while no port drains.
        ctrl.ob_xoff_on = 12'd2047;
        ctrl.ob_xoff_off = 12'd2000;
        ctrl.ob_port_xoff_on = 12'd2047;
        stop_ports_until = cycle + slots * SLOT_CYCLES;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        $display("free rows %0d when xoff rose, lowest %0d, taken after it %0d (headroom %0d)",
                 free_at_xoff, min_free, free_at_xoff - min_free, HEADROOM_CELLS);
        if (!xoff_seen_before) fail("xoff never rose");
        if (free_at_xoff - min_free > HEADROOM_CELLS) fail("more cells than the headroom");
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
      end
      "slow": begin
        // One slow port collects most of the traffic and drives xoff through its own limit.
        ctrl.ob_port_xoff_on = 12'd600;
        slow_port = 3;
        slow_percent = 25;
        hot_percent = 20;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        if (xoff_slots == 0) fail("xoff never seen");
      end
      "errors": begin
        error_percent = 6;
        load_percent = 80;
        row_flips = 1'b1;
        mcast_percent = 30;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b0);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_ECC_DROP, lost, "ECC drops");
        reg_access(1'b0, REG_CORRECTED, data, error);
        $display("flips %0d single %0d double, corrected %0d, ECC drops %0d", flips_single,
                 flips_double, data, lost);
        if (data == 0 || lost == 0) fail("no ECC event reached a read");
        if (seen_corrected_pulses == 0 || seen_corrected_pulses > 64'(data)) begin
          fail($sformatf("%0d corrected pulses", seen_corrected_pulses));
        end
        if (seen_uncorrectable_pulses == 0 || seen_uncorrectable_pulses > lost) begin
          fail($sformatf("%0d uncorrectable pulses", seen_uncorrectable_pulses));
        end
      end
      "overflow": begin
        // Sources ignore xoff while every port is stopped, so the buffer fills and drops.
        obey_xoff = 1'b0;
        stop_ports_until = cycle + slots * SLOT_CYCLES / 2;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b0);
        expect_reg(REG_PLACEMENT, lost, "placement drops");
        reg_access(1'b0, REG_WRITTEN, data, error);
        written = 64'(data);
        if (written != sent_good - lost) fail($sformatf("written %0d", written));
        if (lost == 0) fail("buffer never overflowed");
      end
      "mcast": begin
        // Fan-out 1 to 8 on the direct links, unicast on the CMs, ports ready at random rates.
        mcast_percent = 60;
        random_ready = 1'b1;
        for (int p = 0; p < N; p++) ready_percent[p] = $urandom_range(10, 100);
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_WRITTEN, sent_rows, "cells written");
        $display("multicast cells %0d copies %0d, most pages %0d, most page writes a slot %0d",
                 expect_mcast_cells, expect_mcast_copies, most_pages, most_page_writes);
        if (expect_mcast_cells < 1000 || xoff_slots == 0) fail("multicast run too thin");
      end
      "overload": begin
        // Every direct link sends a copy to all eight ports every slot the class allows, so the
        // port queues take 8 to 15 cells a slot and drain one.
        mcast_percent = 100;
        fanout_all = 1'b1;
        random_ready = 1'b1;
        for (int p = 0; p < N; p++) ready_percent[p] = $urandom_range(30, 100);
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_WRITTEN, sent_rows, "cells written");
        $display("multicast cells %0d copies %0d, most pages %0d, most page writes a slot %0d",
                 expect_mcast_cells, expect_mcast_copies, most_pages, most_page_writes);
        if (most_page_writes != 2) fail("no queue wrote two pages in a slot");
        if (most_pages < CAPACITY / PAGE_CELLS / 4) fail("queues never grew deep");
      end
      "order": begin
        // Skipped and late stamps, source restarts and stamps that wrap, with CRC faults.
        mcast_percent = 70;
        gap_percent = 30;
        late_percent = 20;
        epoch_percent = 5;
        error_percent = 2;
        for (int s = 0; s < MAX_PORTS; s++) begin
          for (int c = 0; c < NUM_CLASSES; c++) mcast_seq[s][c] = SEQ_W'(SEQ_MOD - 40);
        end
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        $display("multicast lost %0d reordered %0d resyncs %0d", expect_mcast_lost,
                 expect_mcast_reordered, expect_mcast_resyncs);
        if (expect_mcast_lost == 0 || expect_mcast_reordered == 0 || expect_mcast_resyncs == 0) begin
          fail("order run without gaps, late stamps or restarts");
        end
      end
      "sparse": begin
        // One source per direct link sends a copy every slot, and the last port is in its set
        // only after more than 2^15 stamps have passed.
        mcast_percent = 100;
        sparse = 1'b1;
        sparse_since = 40000;
        load_percent = 100;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        $display("sparse copies after a long gap %0d", sparse_far);
        if (sparse_far < 2) fail("no copy came after a gap of 2^15 stamps");
        if (expect_mcast_reordered != 0 || expect_mcast_lost != 0) fail("model saw disorder");
      end
      "inject": begin
        // Single and double row errors through the injection port, one at a time.
        mcast_percent = 0;
        sending = 1'b1;
        watch_rows = 1'b1;
        for (int i = 0; i < slots / 50; i++) begin
          run_slots(50);
          inject(i % 3 != 2, i % 3 == 2, 1'b0);

          // A request waits for the next cell written, and xoff on both classes can hold the
          // sources back for several slots. Sending stops only after a cell has been sent
          // behind the request, so the last request is not left pending at the drain.
          rows_before = sent_rows;
          for (int wait_slots = 0; sent_rows == rows_before && wait_slots < 1000; wait_slots++) begin
            run_slots(1);
          end
          if (sent_rows == rows_before) fail("no cell sent after an injection request");
        end
        drain();
        final_checks(1'b0);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_CORRECTED, injected_single, "ECC corrected");
        expect_reg(REG_ECC_DROP, injected_double, "ECC drops");
        $display("injected %0d single %0d double, lost %0d", injected_single, injected_double, lost);
        if (lost != injected_double) fail($sformatf("%0d cells lost", lost));
        if (seen_corrected_pulses != injected_single) fail("corrected pulses");
        if (seen_uncorrectable_pulses != injected_double) fail("uncorrectable pulses");
      end
      "pointer": begin
        // A pointer parity error freezes the buffer. Reset brings it back.
        mcast_percent = 40;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots / 2);

        // Sources stop before the request is made and a single cell then takes it, so no other
        // cell is in flight at the freeze. A flipped entry that lands in an empty queue can
        // freeze the buffer within two slots of its write. The ports hold still for 30 slots
        // to leave a backlog ahead of it.
        sending = 1'b0;
        watch_rows = 1'b0;
        stop_ports_until = cycle + 30 * SLOT_CYCLES;
        run_slots(4);
        inject(1'b0, 1'b0, 1'b1);
        side_request = '{link: $urandom_range(0, L - 1), beats: '0, bit_index: 0, marker: 1'b0};
        side_pending = 1'b1;
        wait (!side_pending);
        expect_parity = 1;

        // The freeze comes when the flipped entry is dequeued, after every cell queued ahead of
        // it at its port. A port gets at least one read every two slots when all ports share a
        // group, so the backlog of the busiest port bounds the wait.
        freeze_limit = (stop_ports_until - cycle) / SLOT_CYCLES + 2 * most_waiting() + 8;
        freeze_slots = 0;
        do begin
          run_slots(1);
          freeze_slots++;
          reg_access(1'b0, REG_XOFF, data, error);
        end while (data[8] != 1'b1 && freeze_slots < freeze_limit);
        $display("frozen after %0d slots, limit %0d", freeze_slots, freeze_limit);
        if (data[8] != 1'b1) fail("buffer not frozen");
        reg_access(1'b0, REG_WRITTEN, data, error);
        written = 64'(data);
        if (written != sent_rows) fail($sformatf("%0d rows written before the freeze", written));
        mcast_before_freeze = expect_mcast_cells;
        copies_before_freeze = expect_mcast_copies;
        // Sources ignore xoff now, so the frozen buffer sees arrivals it must drop.
        obey_xoff = 1'b0;
        sending = 1'b1;
        run_slots(50);
        expect_reg(REG_WRITTEN, written, "cells written while frozen");
        drain();
        expect_mcast_cells  = mcast_before_freeze;
        expect_mcast_copies = copies_before_freeze;
        final_checks(1'b0);
        reg_access(1'b0, REG_WRITTEN, data, error);
        written = 64'(data);
        expect_reg(REG_PLACEMENT, sent_rows - written, "placement drops while frozen");
        $display("rows sent %0d written %0d, copies delivered %0d", sent_rows, written, delivered);
        if (sent_rows == written) fail("no arrival while frozen");
        obey_xoff = 1'b1;
        reset_pulse();
        expect_parity = 0;
        seen_fatal_pulses = 0;
        expect_reg(REG_XOFF, 0, "status after reset");
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(500);
        drain();
        final_checks(1'b1);
      end
      "sync": begin
        // Markers on the direct links between unicast cells, kept in order behind the cells of
        // their flows and handed on with the marker bit.
        sync_percent = 30;
        random_ready = 1'b1;
        for (int p = 0; p < N; p++) ready_percent[p] = $urandom_range(30, 100);
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_WRITTEN, sent_rows, "cells written");
        $display("markers sent %0d delivered %0d", markers_sent, markers_delivered);
        if (markers_sent < 1000 || markers_delivered != markers_sent) fail("markers went missing");
      end
      "side": begin
        // Side bits on beats 1 and 2, one case at a time on every link, then under load.
        side_case_t cases[$];
        int unsigned failed_cases = 0;
        for (int l = 0; l < L; l++) begin
          for (int beats = 1; beats <= 3; beats++) begin
            foreach (SIDE_BITS[s]) begin
              cases.push_back('{link: l, beats: BEATS'(beats << 1), bit_index: SIDE_BITS[s],
                                marker: 1'b0});
              if (l < K) begin
                cases.push_back('{link: l, beats: BEATS'(beats << 1), bit_index: SIDE_BITS[s],
                                  marker: 1'b1});
              end
            end
          end
        end
        foreach (cases[c]) begin
          automatic int unsigned errors_before = errors;
          run_side_case(cases[c]);
          if (errors != errors_before) failed_cases++;
        end
        $display("side cases %0d, failed %0d, side hits %0d", cases.size(), failed_cases,
                 side_hits);
        if (markers_sent != 9 * K) fail("side cases without their markers");

        side_percent = 20;
        sync_percent = 20;
        mcast_percent = 20;
        random_ready = 1'b1;
        for (int p = 0; p < N; p++) ready_percent[p] = $urandom_range(30, 100);
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        drain();
        final_checks(1'b1);
        expect_reg(REG_PLACEMENT, 0, "placement drops");
        expect_reg(REG_WRITTEN, sent_rows, "cells written");
        $display("side hits %0d, markers sent %0d delivered %0d", side_hits, markers_sent,
                 markers_delivered);
        if (side_hits < 2000 || markers_delivered != markers_sent) fail("side run too thin");
        if (seen_spare_pulses != 0) fail("err_o pulse on a spare bit");
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    // Clear by write and an unmapped offset
    reg_access(1'b1, REG_WRONG_OM, data, error);
    expect_reg(REG_WRONG_OM, 0, "wrong OM after clear");
    reg_access(1'b1, REG_MCAST_COPIES, data, error);
    expect_reg(REG_MCAST_COPIES, 0, "multicast copies after clear");
    reg_access(1'b0, 16'h00C0, data, error);
    if (!error) fail("offset 0xc0 answered without error");
    reg_access(1'b0, 16'h0100, data, error);
    if (!error) fail("offset 0x100 answered without error");

    $display("conservation reads %0d, errors %0d", conservation_reads, errors);
    if (conservation_reads == 0) fail("conservation never read");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
