// Output buffer of the packet build against a scoreboard of descriptors, reads and releases.
module tb_output_buffer_pkt;
  import rsf_pkg::*;

  localparam rsf_cfg_t CFG = RSF_CFG_FULL;
  localparam int unsigned OM = 3;
  localparam int unsigned K = CFG.modules;
  localparam int unsigned L = K + CFG.cms;
  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned CAPACITY = CFG.ob_cells;
  localparam int unsigned ADDR_W = $clog2(CAPACITY);
  localparam int unsigned ERR_W = MAX_LINKS + 4;
  localparam time CLOCK_PERIOD = 10;
  localparam int unsigned FLOWS = MAX_PORTS * MAX_PORTS_PER_MODULE * NUM_CLASSES;
  localparam int unsigned HISTORY = 64;
  // A decision for link slot T sees the xoff that the buffer drove in phase 2 of slot T - 6.
  localparam int unsigned XOFF_AGE = 22;
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  // Register offsets
  localparam logic [15:0] REG_WRITTEN = 16'h00;
  localparam logic [15:0] REG_CORRECTED = 16'h0C;
  localparam logic [15:0] REG_ECC_DROP = 16'h10;
  localparam logic [15:0] REG_PLACEMENT = 16'h08;
  localparam logic [15:0] REG_FREE = 16'h18;
  localparam logic [15:0] REG_QUEUED = 16'h1C;
  localparam logic [15:0] REG_ACCOUNTED = 16'h24;
  localparam logic [15:0] REG_TX = 16'h28;
  localparam logic [15:0] REG_WRONG_OM = 16'h04;
  localparam logic [15:0] REG_CRC = 16'h40;
  localparam logic [15:0] REG_LINK = 16'h80;

  import "DPI-C" function int unsigned tb_cell_crc(
    input bit [SIDE_W-1:0] tag,
    input bit [CELL_W-1:0] cell_bits
  );

  typedef struct {
    rsf_tag_t          tag;
    logic [CELL_W-1:0] data;
  } cell_t;

  typedef struct {
    logic [ADDR_W-1:0] addr;
    rsf_tag_t          tag;
    logic [CELL_W-1:0] data;
    bit                error;
  } held_t;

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
  logic desc_valid[N];
  logic desc_ready[N];
  rsf_pkt_desc_t desc[N];
  logic read_valid[N];
  logic read_ready[N];
  logic [ADDR_W-1:0] read_addr[N];
  logic release_valid[N];
  logic release_ready[N];
  logic [ADDR_W-1:0] release_addr[N];
  rsf_reg_req_t reg_req;
  rsf_reg_rsp_t reg_rsp;
  logic [ERR_W-1:0] err;
  logic drained;
  rsf_ram_inject_t ram_inject = '0;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  rsf_output_buffer #(
      .CFG   (CFG),
      .PACKET(1'b1)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .om_index_i     (MOD_W'(OM)),
      .ram_inject_i   (ram_inject),
      .phase_i        (phase),
      .ctrl_i         (ctrl),
      .link_i         (links),
      .xoff_o         (xoff),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_data_o    (beat_data),
      .beat_side_o    (beat_side),
      .beat_last_o    (beat_last),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready),
      .desc_o         (desc),
      .read_valid_i   (read_valid),
      .read_ready_o   (read_ready),
      .read_addr_i    (read_addr),
      .release_valid_i(release_valid),
      .release_ready_o(release_ready),
      .release_addr_i (release_addr),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp),
      .err_o          (err),
      .drained_o      (drained)
  );

  // ---------------------------------------------------------------- TEST STATE
  string mode;
  int unsigned seed;
  int unsigned slots;
  int unsigned errors = 0;
  bit sending = 1'b0;
  int unsigned load_percent = 100;
  int unsigned mcast_percent = 0;
  int unsigned release_percent = 20;  // descriptors answered by a release
  int unsigned hold_limit = 8;  // descriptors a port keeps before it reads or releases
  bit holding[N];  // the port takes descriptors and neither reads nor releases
  bit any_phase = 1'b0;  // descriptors taken in every phase, not only phase 0
  int unsigned ready_percent = 100;
  int unsigned side_percent = 0;  // cells with side bits set on beats 1 and 2

  cell_t expected[FLOWS][$];
  held_t to_read[N][$];
  held_t to_release[N][$];
  held_t returning[N][$];
  held_t reading[N];
  held_t releasing[N];
  // A copy leaves its list in the step that schedules its valid, and the valid rises only after
  // that step, so the waiting loops count these flags instead.
  bit read_issued[N];
  bit release_issued[N];
  int unsigned row_copies[CAPACITY];  // copies of a row the ports hold
  longint unsigned sent_copies = 0;
  longint unsigned sent_rows = 0;
  longint unsigned descriptors = 0;
  longint unsigned desc_errors = 0;
  longint unsigned reads = 0;
  longint unsigned releases = 0;
  longint unsigned delivered = 0;
  longint unsigned dropped_reads = 0;
  longint unsigned injected_single = 0;
  longint unsigned injected_double = 0;
  logic [NUM_CLASSES-1:0] xoff_history[HISTORY];
  longint unsigned expect_link[L];
  longint unsigned seen_link_pulses[L];
  longint unsigned seen_other_pulses = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %0t %s", $time, message);
  endtask

  function automatic int unsigned flow_of(input rsf_tag_t tag, input int unsigned port);
    return (32'(tag.src_port) * MAX_PORTS_PER_MODULE + port) * NUM_CLASSES + 32'(tag.cls);
  endfunction

  function automatic int unsigned rows_held();
    int unsigned rows = 0;
    for (int a = 0; a < CAPACITY; a++) rows += 32'(row_copies[a] != 0);
    return rows;
  endfunction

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

  // ---------------------------------------------------------------- SIDE ERRORS
  localparam int unsigned SIDE_BITS[3] = '{0, SIDE_W / 2, SIDE_W - 1};

  typedef struct {
    int unsigned link;
    logic [BEATS-1:0] beats;  // beats with the side bit set
    int unsigned bit_index;
  } side_case_t;

  side_case_t side_request;
  bit side_pending = 1'b0;
  longint unsigned side_hits = 0;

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

  // A cell per direct link, some of them multicast, and a bulk run of one IM on the CM links.
  task automatic make_slot(input int unsigned slot);
    logic [NUM_CLASSES-1:0] seen_xoff;
    int unsigned bulk_im;
    seen_xoff = '0;
    if (slot * SLOT_CYCLES >= XOFF_AGE)
      seen_xoff = xoff_history[(slot*SLOT_CYCLES-XOFF_AGE)%HISTORY];
    bulk_im = $urandom_range(0, K - 1);
    for (int l = 0; l < L; l++) begin
      int unsigned cls;
      rsf_tag_t tag;
      logic [CELL_W-1:0] data;
      for (int b = 0; b < BEATS; b++) plan[l][b] = IDLE_BEAT;
      cls = $urandom_range(0, 1);
      if (seen_xoff[cls]) cls = 1 - cls;
      if (side_pending && l == side_request.link) begin
        cls = $urandom_range(0, 1);
      end else if (!sending || seen_xoff[cls] || $urandom_range(0, 99) >= load_percent) begin
        continue;
      end
      tag = '0;
      tag.src_port = PORT_W'(((l < K) ? l : bulk_im) * N + $urandom_range(0, N - 1));
      tag.dest_om = MOD_W'(OM);
      tag.cls = 1'(cls);
      tag.seq = SEQ_W'($urandom);
      if (l < K && mcast_percent != 0 && $urandom_range(0, 99) < mcast_percent) begin
        tag.mcast = 1'b1;
        tag.group = GROUP_W'($urandom);
        while (tag.dest_ports == '0) tag.dest_ports = 8'($urandom_range(1, (1 << N) - 1));
      end else begin
        tag.dest_ports = 8'(1) << $urandom_range(0, N - 1);
      end
      build_cell(tag, plan[l], data);
      if (side_pending && l == side_request.link) begin
        set_side(l, side_request.beats, side_request.bit_index);
        side_pending = 1'b0;
      end else if (side_percent != 0 && $urandom_range(0, 99) < side_percent) begin
        set_side(l, BEATS'($urandom_range(1, 3) << 1), $urandom_range(0, SIDE_W - 1));
      end
      sent_rows++;
      for (int p = 0; p < N; p++) begin
        if (tag.dest_ports[p]) begin
          expected[flow_of(tag, p)].push_back('{tag: tag, data: data});
          sent_copies++;
        end
      end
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
      for (int b = 0; b < ERR_W; b++) begin
        if (b < L && err[b]) seen_link_pulses[b]++;
        else if (b >= L && err[b]) seen_other_pulses++;
      end
      cycle++;
      phase <= 2'(cycle % SLOT_CYCLES);
      if (cycle >= 2 && (cycle - 2) % SLOT_CYCLES == 0) make_slot((cycle - 2) / SLOT_CYCLES);
      for (int l = 0; l < L; l++) begin
        links[l] <= (cycle >= 2) ? plan[l][(cycle-2)%SLOT_CYCLES] : IDLE_BEAT;
      end
    end
  end

  // ---------------------------------------------------------------- DESCRIPTORS
  // Every descriptor must be the oldest copy of its flow not yet described, and no port may be
  // handed a row it already holds.
  task automatic take_descriptor(input int unsigned port, input rsf_pkt_desc_t item);
    int unsigned flow;
    cell_t want;
    held_t entry;
    logic [79:0] seg;
    flow = flow_of(item.tag, port);
    descriptors++;
    if (expected[flow].size() == 0) begin
      fail($sformatf("port %0d descriptor of flow %0d, none queued", port, flow));
      return;
    end
    want = expected[flow].pop_front();
    seg  = {47'b0, want.data[64:32]};
    if (item.tag != want.tag)
      fail($sformatf("port %0d descriptor tag %h, expected %h", port, item.tag, want.tag));
    if (item.error) begin
      desc_errors++;
    end else if (item.seg != seg) begin
      fail($sformatf("port %0d descriptor segment fields %h, expected %h", port, item.seg, seg));
    end
    if (32'(item.addr) >= CAPACITY) fail($sformatf("port %0d address %0d", port, item.addr));
    foreach (to_read[port][i]) begin
      if (to_read[port][i].addr == ADDR_W'(item.addr)) fail("row described twice to one port");
    end
    foreach (to_release[port][i]) begin
      if (to_release[port][i].addr == ADDR_W'(item.addr)) fail("row described twice to one port");
    end
    entry = '{addr: ADDR_W'(item.addr), tag: want.tag, data: want.data, error: item.error};
    row_copies[entry.addr]++;
    if ($urandom_range(0, 99) < release_percent) to_release[port].push_back(entry);
    else to_read[port].push_back(entry);
  endtask

  function automatic held_t take_random(inout held_t list[$]);
    int unsigned index = $urandom_range(0, list.size() - 1);
    held_t entry = list[index];
    list.delete(index);
    return entry;
  endfunction

  bit take_desc[N];
  bit draining = 1'b0;

  for (genvar p = 0; p < N; p++) begin : g_desc_ready
    assign desc_ready[p] = rst_n && take_desc[p] && (any_phase || phase == 2'd0);
  end

  // ---------------------------------------------------------------- PORTS
  logic [BEATS-1:0][BEAT_W-1:0] rx_data[N];
  logic [SIDE_W-1:0] rx_tag[N];
  int unsigned rx_beat[N];

  task automatic check_cell(input int unsigned port, input logic [SIDE_W-1:0] tag,
                            input logic [CELL_W-1:0] data, input logic [31:0] crc);
    held_t want;
    delivered++;
    if (returning[port].size() == 0) begin
      fail($sformatf("port %0d cell with no read", port));
      return;
    end
    want = returning[port].pop_front();
    if (tag != want.tag || data != want.data) begin
      fail($sformatf("port %0d read of row %0d returned another cell", port, want.addr));
    end
    if (crc != tb_cell_crc(want.tag, want.data)) fail($sformatf("port %0d CRC", port));
  endtask

  always @(posedge clk) begin
    if (seed_traffic && !ports_seeded) begin
      process::self().srandom(seed + 2);
      ports_seeded = 1'b1;
    end
    if (!rst_n) begin
      for (int p = 0; p < N; p++) begin
        rx_beat[p] = 0;
        beat_ready[p] <= 1'b0;
        read_valid[p] <= 1'b0;
        release_valid[p] <= 1'b0;
        read_issued[p] = 1'b0;
        release_issued[p] = 1'b0;
        take_desc[p] = 1'b0;
      end
    end else begin
      for (int p = 0; p < N; p++) begin
        if (desc_valid[p] && desc_ready[p]) take_descriptor(p, desc[p]);

        // A copy whose header failed holds an uncorrectable row, which the transmit FIFO drops.
        if (read_valid[p] && read_ready[p]) begin
          reads++;
          row_copies[reading[p].addr]--;
          if (reading[p].error) dropped_reads++;
          else returning[p].push_back(reading[p]);
          read_valid[p] <= 1'b0;
          read_issued[p] = 1'b0;
        end
        if (release_valid[p] && release_ready[p]) begin
          releases++;
          row_copies[releasing[p].addr]--;
          release_valid[p] <= 1'b0;
          release_issued[p] = 1'b0;
        end

        if (!(read_valid[p] && !read_ready[p]) && to_read[p].size() != 0 && !holding[p]
            && (draining || to_read[p].size() + to_release[p].size() > hold_limit)) begin
          reading[p] = take_random(to_read[p]);
          read_valid[p] <= 1'b1;
          read_issued[p] = 1'b1;
          read_addr[p]  <= reading[p].addr;
        end
        if (!(release_valid[p] && !release_ready[p]) && to_release[p].size() != 0 && !holding[p]
            && (draining || to_read[p].size() + to_release[p].size() > hold_limit)) begin
          releasing[p] = take_random(to_release[p]);
          release_valid[p] <= 1'b1;
          release_issued[p] = 1'b1;
          release_addr[p]  <= releasing[p].addr;
        end

        if (beat_valid[p] && beat_ready[p]) begin
          int unsigned b;
          b = rx_beat[p];
          rx_data[p][b] = beat_data[p];
          if (b == 0) rx_tag[p] = beat_side[p];
          if (mode == "side" && (b == 1 || b == 2) && beat_side[p] != '0)
            fail($sformatf("port %0d side %h on beat %0d", p, beat_side[p], b));
          if (beat_last[p] != (b == BEATS - 1)) fail($sformatf("port %0d last on beat %0d", p, b));
          if (b == BEATS - 1) begin
            check_cell(p, rx_tag[p], rx_data[p], beat_side[p][31:0]);
            rx_beat[p] = 0;
          end else begin
            rx_beat[p] = b + 1;
          end
        end
        beat_ready[p] <= $urandom_range(0, 99) < ready_percent;
        take_desc[p] = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  bit reg_busy = 1'b0;

  task automatic reg_access(input logic [15:0] addr, output logic [31:0] data);
    wait (!reg_busy);
    reg_busy = 1'b1;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b0, addr: addr, wdata: '0};
    @(posedge clk);
    reg_req <= '0;
    #1;
    if (!reg_rsp.ready || reg_rsp.error) fail($sformatf("register %h did not answer", addr));
    data = reg_rsp.rdata;
    reg_busy = 1'b0;
  endtask

  task automatic reg_write(input logic [15:0] addr);
    wait (!reg_busy);
    reg_busy = 1'b1;
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: 1'b1, addr: addr, wdata: '0};
    @(posedge clk);
    reg_req <= '0;
    #1;
    if (!reg_rsp.ready || reg_rsp.error) fail($sformatf("register %h did not take a write", addr));
    reg_busy = 1'b0;
  endtask

  task automatic expect_reg(input logic [15:0] addr, input longint unsigned value,
                            input string name);
    logic [31:0] data;
    reg_access(addr, data);
    if (64'(data) != value) fail($sformatf("%s read %0d, expected %0d", name, data, value));
  endtask

  // Free rows plus queued copies plus pending reads plus held copies, less the extra copies,
  // stay the capacity while traffic runs.
  bit watch_rows = 1'b0;
  longint unsigned conservation_reads = 0;

  initial begin
    logic [31:0] data;
    forever begin
      repeat (37 * SLOT_CYCLES) @(posedge clk);
      if (watch_rows && rst_n) begin
        reg_access(REG_ACCOUNTED, data);
        if (data != CAPACITY) fail($sformatf("rows accounted %0d", data));
        conservation_reads++;
      end
    end
  end

  // ---------------------------------------------------------------- ERROR INJECTION
  task automatic inject(input bit double);
    @(posedge clk);
    ram_inject <= '{row_single: !double, row_double: double, pointer: 1'b0};
    @(posedge clk);
    ram_inject <= '0;
    if (double) injected_double++;
    else injected_single++;
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  task automatic run_slots(input int unsigned count);
    int unsigned start = cycle;
    while (cycle < start + count * SLOT_CYCLES) @(posedge clk);
  endtask

  function automatic longint unsigned left_in_queues();
    longint unsigned left = 0;
    for (int f = 0; f < FLOWS; f++) left += expected[f].size();
    return left;
  endfunction

  function automatic longint unsigned left_with_ports();
    longint unsigned left = 0;
    for (int p = 0; p < N; p++) begin
      left += to_read[p].size() + to_release[p].size() + returning[p].size();
      left += 32'(read_issued[p]) + 32'(release_issued[p]);
    end
    return left;
  endfunction

  // Waits until every copy was described, and unless the ports hold them, read or released.
  task automatic settle();
    int unsigned waited = 0;
    sending  = 1'b0;
    draining = 1'b1;
    while (waited < 40000) begin
      @(posedge clk);
      waited++;
      if (waited % 64 == 0 && left_in_queues() == 0 && (holding[0] || left_with_ports() == 0))
        break;
    end
    repeat (40) @(posedge clk);
  endtask

  task automatic check_links();
    for (int l = 0; l < L; l++) begin
      expect_reg(REG_LINK + 16'(4 * l), expect_link[l], $sformatf("link errors link %0d", l));
      expect_reg(REG_CRC + 16'(4 * l), 0, $sformatf("CRC drops link %0d", l));
      if (seen_link_pulses[l] != expect_link[l]) begin
        fail($sformatf(
             "link %0d pulses %0d, expected %0d", l, seen_link_pulses[l], expect_link[l]));
      end
    end
    expect_reg(REG_WRONG_OM, 0, "wrong OM drops");
    if (seen_other_pulses != 0) begin
      fail($sformatf("%0d pulses outside the link bits", seen_other_pulses));
    end
  endtask

  // One side case on idle links: its own link error count and pulse, and the cell read back
  // intact.
  task automatic run_side_case(input side_case_t hit);
    automatic int unsigned errors_before = errors;
    automatic int unsigned waited = 0;
    side_request = hit;
    side_pending = 1'b1;
    wait (!side_pending);
    while ((left_in_queues() != 0 || left_with_ports() != 0) && waited < 50 * SLOT_CYCLES) begin
      @(posedge clk);
      waited++;
    end
    run_slots(2);
    if (left_in_queues() != 0 || left_with_ports() != 0) fail("cell not read back");
    check_links();
    if (errors != errors_before) begin
      fail($sformatf("side case link %0d beats %b bit %0d", hit.link, hit.beats, hit.bit_index));
    end

    // Clear so the next case starts from zero
    for (int l = 0; l < L; l++) begin
      reg_write(REG_LINK + 16'(4 * l));
      reg_write(REG_CRC + 16'(4 * l));
      expect_link[l] = 0;
      seen_link_pulses[l] = 0;
    end
  endtask

  task automatic final_checks();
    logic [31:0] data;
    $display("rows %0d copies %0d descriptors %0d reads %0d releases %0d delivered %0d", sent_rows,
             sent_copies, descriptors, reads, releases, delivered);
    if (left_in_queues() != 0) fail($sformatf("%0d copies never described", left_in_queues()));
    if (left_with_ports() != 0)
      fail($sformatf("%0d copies still with the ports", left_with_ports()));
    if (descriptors != sent_copies) fail("descriptor count differs from the copies sent");
    if (reads + releases != descriptors) fail("reads and releases differ from the descriptors");
    if (delivered != reads - dropped_reads) fail("cells delivered differ from the reads");
    if (rows_held() != 0) fail("rows still held in the model");
    expect_reg(REG_QUEUED, 0, "queued cells");
    expect_reg(REG_FREE, CAPACITY, "free rows");
    expect_reg(REG_ACCOUNTED, CAPACITY, "rows accounted");
    expect_reg(REG_TX, 0, "transmit cells");
    expect_reg(REG_PLACEMENT, 0, "placement drops");
    expect_reg(REG_WRITTEN, sent_rows, "cells written");
    if (u_dut.rows_in_use != 0) fail($sformatf("%0d rows in use by class", u_dut.rows_in_use));
    if (!drained) fail("drained low with nothing left in the buffer");
    if (conservation_reads == 0 && watch_rows) fail("conservation never read");
  endtask

  initial begin
    logic [31:0] data;
    longint unsigned start_delivered;
    longint unsigned copies_held;
    int unsigned min_held;
    int unsigned waited;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    seed_traffic = $test$plusargs("seed_traffic");
    if (!$value$plusargs("slots=%d", slots)) slots = 3000;
    if (!$value$plusargs("mode=%s", mode)) mode = "mixed";
    if (!$value$plusargs("min_held=%d", min_held)) min_held = 0;
    process::self().srandom(seed);
    $display("mode %s seed %0d slots %0d", mode, seed, slots);
    reg_req = '0;
    ctrl = '0;
    ctrl.ob_xoff_on = 12'd1800;
    ctrl.ob_xoff_off = 12'd1500;
    ctrl.ob_port_xoff_on = 12'd1700;
    for (int a = 0; a < CAPACITY; a++) row_copies[a] = 0;
    for (int l = 0; l < L; l++) begin
      expect_link[l] = 0;
      seen_link_pulses[l] = 0;
    end
    for (int p = 0; p < N; p++) begin
      holding[p] = 1'b0;
      read_valid[p] = 1'b0;
      release_valid[p] = 1'b0;
      read_issued[p] = 1'b0;
      release_issued[p] = 1'b0;
      read_addr[p] = '0;
      release_addr[p] = '0;
    end
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    expect_reg(REG_FREE, CAPACITY, "free rows after reset");
    case (mode)
      "mixed", "mcast", "phases": begin
        // Reads in random order among the held copies, some copies released instead.
        if (mode == "mcast") mcast_percent = 40;
        if (mode == "phases") begin
          any_phase = 1'b1;
          ready_percent = 60;
          hold_limit = 30;
          mcast_percent = 15;
        end
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        settle();
        final_checks();
      end
      "rate": begin
        // Reads only, in descriptor order, with every port backlogged.
        release_percent = 0;
        hold_limit = 0;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(200);
        start_delivered = delivered;
        run_slots(slots);
        $display("cells a slot %0.3f", real'(delivered - start_delivered) / real'(slots));
        if ((delivered - start_delivered) * 100 < 64'(slots) * N * 97) begin
          fail("reads by address below one a slot per port");
        end
        settle();
        final_checks();
      end
      "release": begin
        // The ports hold every copy. Then they give them back port by port, even ports by
        // release and odd ports by read, and a row must be freed when its last copy goes.
        mcast_percent = 50;
        load_percent  = 40;
        for (int p = 0; p < N; p++) holding[p] = 1'b1;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        settle();
        copies_held = left_with_ports();
        $display("copies held %0d in %0d rows", copies_held, rows_held());
        if (copies_held < 64'(min_held)) begin
          fail($sformatf("only %0d copies held, the run needs %0d", copies_held, min_held));
        end
        expect_reg(REG_QUEUED, 0, "queued cells with every copy held");
        expect_reg(REG_FREE, CAPACITY - rows_held(), "free rows with every copy held");
        expect_reg(REG_ACCOUNTED, CAPACITY, "rows accounted with every copy held");
        if (rows_held() < 200) fail($sformatf("only %0d rows held", rows_held()));
        for (int p = 0; p < N; p++) begin
          waited = 0;
          if (p % 2 == 0) begin
            to_release[p] = {to_release[p], to_read[p]};
            to_read[p].delete();
          end else begin
            to_read[p] = {to_read[p], to_release[p]};
            to_release[p].delete();
          end
          holding[p] = 1'b0;
          while ((to_read[p].size() + to_release[p].size() + returning[p].size() != 0
                  || read_issued[p] || release_issued[p]) && waited < 40000) begin
            @(posedge clk);
            waited++;
          end
          repeat (40) @(posedge clk);
          reg_access(REG_FREE, data);
          $display("port %0d gave back its copies, free rows %0d, rows still held %0d", p, data,
                   rows_held());
          if (data != CAPACITY - rows_held()) begin
            fail($sformatf(
                 "free rows %0d after port %0d, expected %0d", data, p, CAPACITY - rows_held()));
          end
          expect_reg(REG_ACCOUNTED, CAPACITY, $sformatf("rows accounted after port %0d", p));
        end
        final_checks();
      end
      "inject": begin
        // Single flips are corrected in the descriptor and the row, a double flip sets the
        // descriptor's error bit and the read is dropped.
        release_percent = 0;
        sending = 1'b1;
        watch_rows = 1'b1;
        fork
          run_slots(slots);
          begin
            for (int i = 0; i < 30; i++) begin
              repeat ($urandom_range(20, 60) * SLOT_CYCLES) @(posedge clk);
              inject(i % 3 == 0);
            end
          end
        join
        settle();
        final_checks();
        $display("injected %0d single %0d double, descriptor errors %0d", injected_single,
                 injected_double, desc_errors);
        if (desc_errors != injected_double) fail("descriptor errors differ from double flips");
        expect_reg(REG_ECC_DROP, dropped_reads, "ECC drops");
        expect_reg(REG_CORRECTED, injected_single, "ECC corrected");
      end
      "side": begin
        // Side bits on beats 1 and 2, one case at a time on every link, then under load.
        side_case_t cases[$];
        int unsigned failed_cases = 0;
        release_percent = 0;
        draining = 1'b1;
        for (int l = 0; l < L; l++) begin
          for (int beats = 1; beats <= 3; beats++) begin
            foreach (SIDE_BITS[s]) begin
              cases.push_back('{link: l, beats: BEATS'(beats << 1), bit_index: SIDE_BITS[s]});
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

        draining = 1'b0;
        release_percent = 10;
        side_percent = 20;
        mcast_percent = 20;
        sending = 1'b1;
        watch_rows = 1'b1;
        run_slots(slots);
        settle();
        final_checks();
        check_links();
        $display("side hits %0d", side_hits);
        if (side_hits < 2000) fail("side run too thin");
      end
      default: fail($sformatf("unknown mode %s", mode));
    endcase
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    #(CLOCK_PERIOD * 2_000_000);
    fail("timeout");
    $finish;
  end

endmodule
