// Output buffer under full link load against a flow scoreboard, with xoff, errors and resets.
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

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  rsf_output_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .om_index_i  (MOD_W'(OM)),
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
      .err_o       (err)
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

  function automatic int unsigned pick_port();
    if (hot_percent != 0 && $urandom_range(0, 99) < hot_percent) return slow_port;
    return $urandom_range(0, N - 1);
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
      rsf_tag_t tag;
      logic [CELL_W-1:0] data;
      for (int b = 0; b < BEATS; b++) plan[l][b] = IDLE_BEAT;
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
          plan[l][$urandom_range(0, BEATS-1)].kind = ($urandom_range(0, 1) == 0) ? 2'b00 : 2'b11;
          expect_link[l]++;
        end
        continue;
      end
      tag = '0;
      tag.src_port = PORT_W'(im * N + $urandom_range(0, N - 1));
      tag.dest_om = MOD_W'(OM);
      tag.dest_ports = 8'(1) << pick_port();
      tag.cls = 1'(cls);
      if (fault == 2) begin
        // Wrong OM, correct CRC
        tag.dest_om = MOD_W'(OM + 1);
        build_cell(tag, plan[l], data);
        expect_wrong++;
      end else if (fault == 3) begin
        // Unicast with two local ports
        tag.dest_ports = 8'b0001_0001 << $urandom_range(0, 3);
        build_cell(tag, plan[l], data);
        expect_wrong++;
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
          expected[flow].push_back('{tag: tag, data: data});
          sent_good++;
        end
      end
    end
  endtask

  // Beat b of slot T's arrivals is on the links in cycle 4T + b + 2.
  always @(posedge clk) begin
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
  int unsigned rx_beat[N];

  int unsigned reset_cycles = 0;

  // Outputs are checked from the second cycle of a reset, once the reset has reached every flop.
  always @(posedge clk) begin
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
          if ((b == 1 || b == 2) && beat_side[p] != '0) fail($sformatf("port %0d side", p));
          if (b == BEATS - 1) begin
            check_cell(p, rx_tag[p], rx_data[p], beat_side[p][31:0]);
            rx_beat[p] = 0;
          end else begin
            rx_beat[p] = b + 1;
          end
        end
        if (cycle < stop_ports_until) beat_ready[p] <= 1'b0;
        else if (p == slow_port) beat_ready[p] <= $urandom_range(0, 99) < slow_percent;
        else beat_ready[p] <= 1'b1;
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

  // Cells of a flow arrive in order. A cell may be missing only where the design counts a drop,
  // which the final count comparison settles.
  task automatic check_cell(input int unsigned port, input rsf_tag_t tag,
                            input logic [BEATS-1:0][BEAT_W-1:0] data, input logic [31:0] crc);
    int unsigned flow;
    int unsigned skipped = 0;
    if (tag.dest_ports != 8'(1) << port) begin
      fail($sformatf("port %0d got a cell for ports %b", port, tag.dest_ports));
      return;
    end
    flow = flow_of(tag, port);
    while (expected[flow].size() != 0 && expected[flow][0].tag.seq != tag.seq) begin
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
    void'(expected[flow].pop_front());
    lost += skipped;
    delivered++;
    slot_delivered++;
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
  task automatic flip_random_row(input bit two_bits);
    int unsigned group = $urandom_range(0, N - 1);
    int unsigned bank = $urandom_range(0, BANKS_PER_GROUP - 1);
    int unsigned row = $urandom_range(0, CAPACITY / N - 1);
    int unsigned first = $urandom_range(0, ROW_W - 1);
    int unsigned second = (first + $urandom_range(1, ROW_W - 1)) % ROW_W;
    logic [ROW_W-1:0] mask;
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
    delivered = 0;
    lost = 0;
  endtask

  task automatic run_slots(input int unsigned count);
    int unsigned start = cycle;
    while (cycle < start + count * SLOT_CYCLES) begin
      @(posedge clk);
      if (error_percent != 0 && $urandom_range(0, 999) < 5) flip_random_row($urandom_range(0, 1));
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

  task automatic final_checks(input bit exact);
    longint unsigned left = 0;
    for (int f = 0; f < FLOWS; f++) left += expected[f].size();
    $display("sent %0d delivered %0d lost %0d left %0d xoff slots %0d", sent_good, delivered, lost,
             left, xoff_slots);
    lost += left;
    if (exact && lost != 0) fail($sformatf("%0d cells lost", lost));
    expect_reg(REG_QUEUED, 0, "queued cells");
    expect_reg(REG_FREE, CAPACITY, "free rows");
    expect_reg(REG_ACCOUNTED, CAPACITY, "rows accounted");
    expect_reg(REG_TX, 0, "transmit cells");
    expect_reg(REG_WRONG_OM, expect_wrong, "wrong OM drops");
    expect_reg(REG_PARITY, 0, "parity errors");
    if (seen_fatal_pulses != 0) fail("fatal pulse without a parity error");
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
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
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
      default: fail($sformatf("unknown mode %s", mode));
    endcase

    // Clear by write and an unmapped offset
    reg_access(1'b1, REG_WRONG_OM, data, error);
    expect_reg(REG_WRONG_OM, 0, "wrong OM after clear");
    reg_access(1'b0, 16'h002C, data, error);
    if (!error) fail("offset 0x2c answered without error");
    reg_access(1'b0, 16'h0100, data, error);
    if (!error) fail("offset 0x100 answered without error");

    $display("conservation reads %0d, errors %0d", conservation_reads, errors);
    if (conservation_reads == 0) fail("conservation never read");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
