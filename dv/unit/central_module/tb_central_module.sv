// Central module against a slot model: routes, drops, marked cells, link errors and counters.
module tb_central_module;
  import rsf_pkg::*;

  localparam rsf_cfg_t CFG = RSF_CFG_FULL;
  localparam int unsigned K = CFG.modules;
  localparam int unsigned CM = 3;
  localparam time CLOCK_PERIOD = 10;
  localparam int unsigned RING = 16;
  localparam int unsigned LATENCY = 2;
  localparam int unsigned COUNTERS = 7;  // the six from offset 0, then SETUP_PARITY_ERRORS
  localparam logic [31:0] CRC_INVERT = 32'hFFFFFFFF;
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  import "DPI-C" function int unsigned tb_cell_crc(
    input bit [SIDE_W-1:0] tag,
    input bit [CELL_W-1:0] cell_bits
  );

  // Injected faults per input and slot
  typedef enum int unsigned {
    FAULT_NONE,
    FAULT_PARITY,
    FAULT_NO_SETUP,
    FAULT_CRC,
    FAULT_TAG,
    FAULT_DEAD,
    FAULT_BAD_IDLE
  } fault_e;

  typedef struct {
    rsf_link_beat_t beats[BEATS];
    rsf_cm_setup_t  setup;
  } input_plan_t;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [1:0] phase;
  rsf_mask_t mask;
  rsf_link_beat_t in_beats[K];
  rsf_cm_setup_t setups[K];
  rsf_link_beat_t out_beats[K];
  rsf_reg_req_t reg_req;
  rsf_reg_rsp_t reg_rsp;
  logic [2*K:0] err;

  always #(CLOCK_PERIOD / 2) clk = ~clk;

  rsf_central_module #(
      .CFG(CFG)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .cm_index_i(CM_W'(CM)),
      .phase_i   (phase),
      .mask_i    (mask),
      .in_i      (in_beats),
      .setup_i   (setups),
      .out_o     (out_beats),
      .reg_req_i (reg_req),
      .reg_rsp_o (reg_rsp),
      .err_o     (err)
  );

  // ---------------------------------------------------------------- CHECK STATE
  int unsigned errors = 0;
  int unsigned seed;
  int unsigned slots;
  longint unsigned expected_count[COUNTERS];
  longint unsigned expected_link[K];
  longint unsigned seen_link_pulses[K];
  longint unsigned seen_fail_pulses;
  longint unsigned seen_setup_pulses;
  longint unsigned expected_setup_pulses;
  longint unsigned fault_seen[7];
  longint unsigned compared_cells = 0;
  longint unsigned collisions = 0;
  rsf_link_beat_t expected_out[RING][K];
  bit expected_known[RING];

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED: %0t %s", $time, message);
  endtask

  function automatic rsf_cm_setup_t make_setup(input logic valid, input logic [MOD_W-1:0] om);
    rsf_cm_setup_t setup;
    setup.valid   = valid;
    setup.dest_om = valid ? om : '0;
    setup.parity  = ^{setup.valid, setup.dest_om};
    return setup;
  endfunction

  function automatic void make_cell(input int unsigned source, input logic [MOD_W-1:0] tag_om,
                                    output rsf_link_beat_t beats[BEATS]);
    rsf_tag_t tag;
    logic [CELL_W-1:0] cell_bits;
    tag = '0;
    tag.src_port = PORT_W'(source * CFG.ports_per_module + $urandom_range(0, 7));
    tag.dest_om = tag_om;
    tag.dest_ports = 8'(1) << $urandom_range(0, 7);
    tag.cls = 1'($urandom);
    tag.seq = SEQ_W'($urandom);
    for (int w = 0; w < CELL_W / 32; w++) cell_bits[32*w+:32] = $urandom;
    for (int b = 0; b < BEATS; b++) begin
      beats[b].kind = LINK_CELL;
      beats[b].data = cell_bits[BEAT_W*b+:BEAT_W];
      beats[b].side = '0;
    end
    beats[0].side = tag;
    beats[BEATS-1].side[31:0] = tb_cell_crc(tag, cell_bits);
  endfunction

  // Per beat, the link rule: a valid idle or a beat of a cell that started at beat 0, with zero
  // side on beats 1 and 2.
  function automatic int unsigned link_errors(input rsf_link_beat_t beats[BEATS]);
    int unsigned count = 0;
    bit started = beats[0].kind == LINK_CELL;
    for (int b = 0; b < BEATS; b++) begin
      if (beats[b].kind == LINK_CELL) begin
        if (b != 0 && !started) count++;
        else if ((b == 1 || b == 2) && beats[b].side != '0) count++;
      end else if (beats[b].kind == LINK_IDLE) begin
        if (beats[b].data != IDLE_DATA || beats[b].side != IDLE_SIDE || (b != 0 && started))
          count++;
      end else begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic bit cell_passes(input rsf_link_beat_t beats[BEATS],
                                     input rsf_cm_setup_t setup);
    rsf_tag_t tag;
    logic [CELL_W-1:0] cell_bits;
    tag = beats[0].side;
    for (int b = 0; b < BEATS; b++) cell_bits[BEAT_W*b+:BEAT_W] = beats[b].data;
    return tag.dest_om == setup.dest_om && tb_cell_crc(tag, cell_bits) == beats[BEATS-1].side[31:0];
  endfunction

  // ---------------------------------------------------------------- SLOT PLAN
  input_plan_t plan_next[K];
  input_plan_t plan_now[K];
  logic masked_next;
  string mode;

  // Side cases, one every SIDE_PERIOD slots so the counters are read and cleared while the CM
  // is empty
  localparam int unsigned SIDE_PERIOD = 32;
  localparam int unsigned SIDE_BITS[3] = '{0, SIDE_W / 2, SIDE_W - 1};

  typedef struct {
    int unsigned input_index;
    logic [BEATS-1:0] beats;  // beats with the side bit set
    int unsigned bit_index;
  } side_case_t;

  side_case_t side_cases[$];

  // A slot of clean cells with one side bit set on beat 1, beat 2 or both of one input.
  task automatic make_side_plan(input int unsigned slot);
    int unsigned order[K];
    side_case_t hit;
    for (int i = 0; i < K; i++) begin
      order[i] = i;
      for (int b = 0; b < BEATS; b++) plan_next[i].beats[b] = IDLE_BEAT;
      plan_next[i].setup = make_setup(1'b0, '0);
    end
    masked_next = 1'b0;
    if (slot % SIDE_PERIOD != 1 || slot / SIDE_PERIOD >= side_cases.size()) return;

    order.shuffle();
    hit = side_cases[slot/SIDE_PERIOD];
    for (int i = 0; i < K; i++) begin
      if (i == hit.input_index || $urandom_range(0, 99) < 75) begin
        make_cell(i, MOD_W'(order[i]), plan_next[i].beats);
        plan_next[i].setup = make_setup(1'b1, MOD_W'(order[i]));
      end
    end
    for (int b = 0; b < BEATS; b++) begin
      if (hit.beats[b]) plan_next[hit.input_index].beats[b].side[hit.bit_index] = 1'b1;
    end
  endtask

  task automatic make_plan(input int unsigned slot);
    int unsigned order[K];
    int unsigned cells[$];
    fault_e fault;
    if (mode == "side") begin
      make_side_plan(slot);
      return;
    end
    for (int i = 0; i < K; i++) order[i] = i;
    order.shuffle();
    for (int i = 0; i < K; i++) begin
      for (int b = 0; b < BEATS; b++) plan_next[i].beats[b] = IDLE_BEAT;
      plan_next[i].setup = make_setup(1'b0, '0);
      if ($urandom_range(0, 99) < 75) begin
        make_cell(i, MOD_W'(order[i]), plan_next[i].beats);
        plan_next[i].setup = make_setup(1'b1, MOD_W'(order[i]));
        cells.push_back(i);
      end
    end

    // Collision between two cells on one output
    if (cells.size() >= 2 && $urandom_range(0, 99) < 8) begin
      cells.shuffle();
      plan_next[cells[1]].setup = plan_next[cells[0]].setup;
      make_cell(cells[1], plan_next[cells[0]].setup.dest_om, plan_next[cells[1]].beats);
      collisions++;
    end

    for (int i = 0; i < K; i++) begin
      fault = FAULT_NONE;
      if ($urandom_range(0, 99) < 12) fault = fault_e'($urandom_range(1, 6));
      if (plan_next[i].setup.valid) begin
        case (fault)
          FAULT_PARITY: plan_next[i].setup.parity ^= 1'b1;
          FAULT_NO_SETUP: plan_next[i].setup = make_setup(1'b0, '0);
          FAULT_CRC: begin
            int unsigned beat = $urandom_range(0, BEATS - 1);
            int unsigned bit_index = $urandom_range(0, BEAT_W - 1);
            plan_next[i].beats[beat].data[bit_index] ^= 1'b1;
          end
          FAULT_TAG: begin
            rsf_tag_t tag = plan_next[i].beats[0].side;
            logic [CELL_W-1:0] cell_bits;
            tag.dest_om = MOD_W'(tag.dest_om + MOD_W'($urandom_range(1, K - 1)));
            for (int b = 0; b < BEATS; b++)
            cell_bits[BEAT_W*b+:BEAT_W] = plan_next[i].beats[b].data;
            plan_next[i].beats[0].side = tag;
            plan_next[i].beats[BEATS-1].side[31:0] = tb_cell_crc(tag, cell_bits);
          end
          default: fault = FAULT_NONE;
        endcase
      end else begin
        case (fault)
          FAULT_PARITY: plan_next[i].setup.parity ^= 1'b1;
          FAULT_DEAD: begin
            for (int b = 0; b < BEATS; b++) begin
              plan_next[i].beats[b].kind = 2'($urandom);
              for (int w = 0; w < BEAT_W / 32; w++) plan_next[i].beats[b].data[32*w+:32] = $urandom;
              plan_next[i].beats[b].side = {$urandom, $urandom};
            end
          end
          FAULT_BAD_IDLE: begin
            int unsigned beat = $urandom_range(0, BEATS - 1);
            int unsigned bit_index = $urandom_range(0, BEAT_W - 1);
            plan_next[i].beats[beat].data[bit_index] ^= 1'b1;
          end
          default: fault = FAULT_NONE;
        endcase
      end
      fault_seen[fault]++;
    end
    masked_next = $urandom_range(0, 99) < 10;
    if (slot == 0) masked_next = 1'b0;
  endtask

  // Expected outputs and counts for the slot whose beats enter from cycle base.
  task automatic predict(input int unsigned base, input bit masked);
    int unsigned claims[K][$];
    bit setup_good[K];
    bit bad_parity[K];
    for (int i = 0; i < K; i++) begin
      rsf_cm_setup_t setup = plan_now[i].setup;
      bad_parity[i] = ^{setup.valid, setup.dest_om, setup.parity};
      setup_good[i] = setup.valid && !bad_parity[i];
      if (setup_good[i]) claims[setup.dest_om].push_back(i);
      expected_link[i] += link_errors(plan_now[i].beats);
      if (bad_parity[i]) expected_count[6]++;
    end
    // One message pulse per slot with any bad setup, cell or not
    for (int i = 0; i < K; i++) begin
      if (bad_parity[i]) begin
        expected_setup_pulses++;
        break;
      end
    end
    for (int i = 0; i < K; i++) begin
      if (plan_now[i].beats[0].kind != LINK_CELL) continue;
      if (bad_parity[i]) expected_count[1]++;
      else if (!setup_good[i]) expected_count[3]++;
      else if (claims[plan_now[i].setup.dest_om].size() > 1) expected_count[2]++;
    end
    for (int j = 0; j < K; j++) begin
      for (int b = 0; b < BEATS; b++) expected_out[(base+b+LATENCY)%RING][j] = IDLE_BEAT;
      if (claims[j].size() == 1) begin
        int unsigned i = claims[j][0];
        bit passes = cell_passes(plan_now[i].beats, plan_now[i].setup);
        for (int b = 0; b < BEATS; b++) begin
          expected_out[(base+b+LATENCY)%RING][j] = plan_now[i].beats[b];
        end
        // Cell beats 1 and 2 leave with zero side, so a side error is not charged again at the OM.
        for (int b = 1; b <= 2; b++) begin
          if (plan_now[i].beats[b].kind == LINK_CELL) begin
            expected_out[(base+b+LATENCY)%RING][j].side = '0;
          end
        end
        if (plan_now[i].beats[0].kind == LINK_CELL) begin
          expected_count[0]++;
          if (masked) expected_count[5]++;
          if (!passes) begin
            expected_count[4]++;
            expected_out[(base+BEATS-1+LATENCY)%RING][j].side[31:0] ^= CRC_INVERT;
          end
          compared_cells++;
        end
      end
    end
    for (int b = 0; b < BEATS; b++) expected_known[(base+b+LATENCY)%RING] = 1'b1;
  endtask

  // ---------------------------------------------------------------- DRIVE AND COMPARE
  int unsigned cycle;
  bit running = 1'b0;
  bit seeded = 1'b0;

  always @(posedge clk) begin
    if (!rst_n || !running) begin
      // The plans are drawn in this process, which has its own generator and would otherwise
      // ignore +seed.
      if (!seeded) begin
        process::self().srandom(seed);
        seeded = 1'b1;
      end
      cycle = 0;
      phase <= 2'd0;
      for (int i = 0; i < K; i++) begin
        in_beats[i] <= IDLE_BEAT;
        setups[i]   <= make_setup(1'b0, '0);
      end
      for (int r = 0; r < RING; r++) expected_known[r] = 1'b0;
    end else begin
      // Compare what the DUT drove in this cycle.
      if (expected_known[cycle%RING]) begin
        for (int j = 0; j < K; j++) begin
          if (out_beats[j] !== expected_out[cycle%RING][j]) begin
            fail($sformatf(
                 "cycle %0d output %0d kind %b side %h, expected kind %b side %h",
                 cycle,
                 j,
                 out_beats[j].kind,
                 out_beats[j].side,
                 expected_out[cycle%RING][j].kind,
                 expected_out[cycle%RING][j].side
                 ));
          end
        end
        expected_known[cycle%RING] = 1'b0;
      end else begin
        for (int j = 0; j < K; j++) begin
          if (out_beats[j] !== IDLE_BEAT)
            fail($sformatf("cycle %0d output %0d not idle", cycle, j));
        end
      end
      for (int i = 0; i < K; i++) begin
        if (err[i]) seen_link_pulses[i]++;
      end
      seen_fail_pulses += $countones(err[2*K-1:K]);
      if (err[2*K]) seen_setup_pulses++;

      // Drive the next cycle.
      cycle++;
      phase <= 2'(cycle % SLOT_CYCLES);
      if (cycle % SLOT_CYCLES == 0) begin
        plan_now = plan_next;
        mask.cm[CM] <= !masked_next;
        predict(cycle, masked_next);
      end
      if (cycle % SLOT_CYCLES == SLOT_CYCLES - 1 && cycle / SLOT_CYCLES < slots) begin
        make_plan(cycle / SLOT_CYCLES + 1);
      end else if (cycle % SLOT_CYCLES == SLOT_CYCLES - 1) begin
        for (int i = 0; i < K; i++) begin
          for (int b = 0; b < BEATS; b++) plan_next[i].beats[b] = IDLE_BEAT;
          plan_next[i].setup = make_setup(1'b0, '0);
        end
        masked_next = 1'b0;
      end
      for (int i = 0; i < K; i++) begin
        in_beats[i] <= plan_now[i].beats[cycle%SLOT_CYCLES];
        setups[i] <= (cycle % SLOT_CYCLES == SLOT_CYCLES - 1) ? plan_next[i].setup : make_setup(
            1'b0, '0
        );
      end
    end
  end

  // ---------------------------------------------------------------- REGISTER ACCESS
  task automatic reg_access(input logic write, input logic [15:0] addr, output logic [31:0] data,
                            output logic error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: addr, wdata: 32'h1234};
    @(posedge clk);
    reg_req <= '0;
    #1;
    if (!reg_rsp.ready) fail($sformatf("no ready for %h", addr));
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic check_counters();
    logic [31:0] value;
    logic error;
    for (int c = 0; c < COUNTERS; c++) begin
      reg_access(1'b0, c == 6 ? 16'h001C : 16'(4 * c), value, error);
      if (error || 64'(value) != expected_count[c]) begin
        fail($sformatf(
             "counter %0d read %0d error %b, expected %0d", c, value, error, expected_count[c]));
      end
    end
    for (int i = 0; i < K; i++) begin
      reg_access(1'b0, 16'(8'h20 + 4 * i), value, error);
      if (error || 64'(value) != expected_link[i]) begin
        fail($sformatf("link %0d errors read %0d, expected %0d", i, value, expected_link[i]));
      end
      if (seen_link_pulses[i] != expected_link[i]) begin
        fail($sformatf(
             "link %0d error pulses %0d, expected %0d", i, seen_link_pulses[i], expected_link[i]));
      end
    end
    if (seen_fail_pulses != expected_count[4]) begin
      fail($sformatf("check pulses %0d, expected %0d", seen_fail_pulses, expected_count[4]));
    end
    if (seen_setup_pulses != expected_setup_pulses) begin
      fail($sformatf("bad-setup pulses %0d, expected %0d", seen_setup_pulses,
                     expected_setup_pulses));
    end
  endtask

  task automatic clear_model();
    for (int c = 0; c < COUNTERS; c++) expected_count[c] = 0;
    for (int i = 0; i < K; i++) begin
      expected_link[i] = 0;
      seen_link_pulses[i] = 0;
    end
    seen_fail_pulses = 0;
    seen_setup_pulses = 0;
    expected_setup_pulses = 0;
  endtask

  task automatic run_slots(input int unsigned count);
    for (int i = 0; i < K; i++) begin
      for (int b = 0; b < BEATS; b++) plan_next[i].beats[b] = IDLE_BEAT;
      plan_next[i].setup = make_setup(1'b0, '0);
      plan_now[i] = plan_next[i];
    end
    masked_next = 1'b0;
    slots = count;
    running = 1'b1;
    wait (cycle >= (count + 3) * SLOT_CYCLES);
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  initial begin
    logic [31:0] value;
    logic error;
    int unsigned first_slots;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("slots=%d", slots)) slots = 4000;
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    process::self().srandom(seed);
    first_slots = slots / 3;
    reg_req = '0;
    mask = '1;
    clear_model();

    if (mode == "side") begin
      int unsigned failed_cases = 0;
      for (int i = 0; i < K; i++) begin
        for (int beats = 1; beats <= 3; beats++) begin
          foreach (SIDE_BITS[s]) begin
            side_cases.push_back('{input_index: i, beats: BEATS'(beats << 1),
                                   bit_index: SIDE_BITS[s]});
          end
        end
      end
      repeat (3) @(posedge clk);
      #3 rst_n = 1'b1;
      fork
        run_slots(side_cases.size() * SIDE_PERIOD);
      join_none

      // Counters, link errors and pulses after each case, then cleared for the next
      foreach (side_cases[c]) begin
        automatic int unsigned errors_before = errors;
        wait (cycle >= (c * SIDE_PERIOD + 4) * SLOT_CYCLES);
        if (expected_link[side_cases[c].input_index] != $countones(side_cases[c].beats)
            || expected_count[0] == 0) begin
          fail("side case not planned");
        end
        check_counters();
        for (int r = 0; r < COUNTERS; r++) begin
          reg_access(1'b1, r == 6 ? 16'h001C : 16'(4 * r), value, error);
        end
        for (int i = 0; i < K; i++) reg_access(1'b1, 16'(8'h20 + 4 * i), value, error);
        clear_model();
        if (errors != errors_before) begin
          failed_cases++;
          fail($sformatf("side case %0d: input %0d beats %b bit %0d", c,
                         side_cases[c].input_index, side_cases[c].beats, side_cases[c].bit_index));
        end
      end
      wait fork;
      running = 1'b0;
      check_counters();

      $display("side cases %0d, failed %0d, cells compared %0d", side_cases.size(), failed_cases,
               compared_cells);
      if (compared_cells < side_cases.size()) fail("too few cells compared");
      if (errors == 0) $display("TEST PASSED");
      $finish;
    end

    // Traffic, then a reset in mid-traffic.
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    fork
      run_slots(slots);
    join_none
    wait (cycle >= first_slots * SLOT_CYCLES + 2);
    #2 rst_n = 1'b0;
    running = 1'b0;
    repeat (2) @(posedge clk);
    for (int j = 0; j < K; j++) begin
      if (out_beats[j] !== IDLE_BEAT) fail($sformatf("output %0d not idle in reset", j));
    end
    disable fork;
    clear_model();
    #3 rst_n = 1'b1;

    // Full run from reset, then counters.
    run_slots(slots);
    running = 1'b0;
    check_counters();

    // Clear by write, unmapped address and status.
    reg_access(1'b1, 16'h0000, value, error);
    reg_access(1'b0, 16'h0000, value, error);
    if (value != 0 || error) fail($sformatf("forwarded after clear %0d", value));
    reg_access(1'b1, 16'h001C, value, error);
    reg_access(1'b0, 16'h001C, value, error);
    if (value != 0 || error) fail($sformatf("setup parity errors after clear %0d", value));
    reg_access(1'b0, 16'h0040, value, error);
    if (!error) fail("unmapped offset 0x40 answered without error");
    reg_access(1'b0, 16'h0100, value, error);
    if (!error) fail("unmapped offset 0x100 answered without error");
    reg_access(1'b0, 16'h0018, value, error);
    if (error || value != 32'(mask.cm[CM])) fail("status register");

    $display("cells compared %0d, collisions %0d, parity %0d, no setup %0d, crc %0d, tag %0d",
             compared_cells, collisions, fault_seen[FAULT_PARITY], fault_seen[FAULT_NO_SETUP],
             fault_seen[FAULT_CRC], fault_seen[FAULT_TAG]);
    $display("dead %0d, bad idle %0d, counters %p", fault_seen[FAULT_DEAD],
             fault_seen[FAULT_BAD_IDLE], expected_count);
    for (int c = 0; c < COUNTERS; c++) begin
      if (expected_count[c] == 0) fail($sformatf("counter %0d never moved", c));
    end
    if (compared_cells < slots) fail("too few cells compared");
    if (errors == 0) $display("TEST PASSED");
    $finish;
  end

endmodule
