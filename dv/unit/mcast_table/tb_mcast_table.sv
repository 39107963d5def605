// Testbench for the multicast table against a reference map array.
module tb_mcast_table;
  import rsf_pkg::*;

  localparam rsf_cfg_t CFG = RSF_CFG_FULL;
  localparam int N = CFG.ports_per_module;

  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always_ff @(posedge clk) cycle <= cycle + 1;

  logic lookup_valid[N];
  logic [GROUP_W-1:0] lookup_group[N];
  logic [MAX_PORTS-1:0] lookup_map[N];
  rsf_reg_req_t reg_req;
  rsf_reg_rsp_t reg_rsp;

  rsf_mcast_table #(
      .CFG(CFG)
  ) u_table (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .lookup_valid_i(lookup_valid),
      .lookup_group_i(lookup_group),
      .lookup_map_o  (lookup_map),
      .reg_req_i     (reg_req),
      .reg_rsp_o     (reg_rsp)
  );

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

  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR at cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------- REFERENCE
  // The clear takes the first MCAST_GROUPS cycles after reset. An access that arrives in them is
  // held and done in the first cycle after, and every other access is answered one cycle later.
  logic [MAX_PORTS-1:0] reference[MCAST_GROUPS];
  int since_reset;
  bit pending_lookup[N];
  logic [MAX_PORTS-1:0] pending_map[N];
  bit held;
  rsf_reg_req_t held_req;
  bit answer_due;
  bit answer_error;
  bit answer_read;
  logic [31:0] answer_data;
  int access_gap;
  int lookup_percent = 60;
  int write_percent = 50;
  bit random_traffic = 1'b0;
  bit access_open;  // an access is out, so no new one is issued
  int lookups_checked;
  int reads_checked;
  int reads_among_lookups;
  int writes_done;
  int held_answers;
  int same_cycle_hits;

  function automatic bit address_ok(rsf_reg_req_t req);
    return req.addr[15:13] == '0 && req.addr[1:0] == '0;
  endfunction

  // Applies an access to the reference and sets the answer of the next cycle.
  function automatic void apply(rsf_reg_req_t req, bit copies_busy);
    automatic int group = int'(req.addr[12:3]);
    automatic int half = int'(req.addr[2]);
    answer_due = 1'b1;
    answer_error = !address_ok(req);
    answer_read = !req.write && address_ok(req);
    if (answer_error) return;
    if (req.write) begin
      reference[group][32*half+:32] = req.wdata;
      writes_done++;
    end else begin
      answer_data = reference[group][32*half+:32];
      if (copies_busy) reads_among_lookups++;
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      since_reset = 0;
      held = 1'b0;
      answer_due = 1'b0;
      for (int l = 0; l < N; l++) pending_lookup[l] = 1'b0;
      for (int g = 0; g < MCAST_GROUPS; g++) reference[g] = '0;
    end else begin
      automatic bit copy_busy[2] = '{1'b0, 1'b0};
      automatic bit sweeping;
      since_reset++;
      sweeping = since_reset <= MCAST_GROUPS;

      // Answers due this cycle
      for (int l = 0; l < N; l++) begin
        if (pending_lookup[l]) begin
          lookups_checked++;
          if (lookup_map[l] != pending_map[l])
            fail($sformatf("port %0d map %h, expected %h", l, lookup_map[l], pending_map[l]));
        end
      end
      if (reg_rsp.ready != answer_due)
        fail($sformatf("ready is %0d, expected %0d", reg_rsp.ready, answer_due));
      if (answer_due) begin
        access_open = 1'b0;
        if (reg_rsp.error != answer_error)
          fail($sformatf("error is %0d, expected %0d", reg_rsp.error, answer_error));
        if (answer_read) begin
          reads_checked++;
          if (reg_rsp.rdata != answer_data)
            fail($sformatf("read data %h, expected %h", reg_rsp.rdata, answer_data));
        end
      end
      answer_due = 1'b0;

      // Requests of this cycle, with the expected answers
      for (int l = 0; l < N; l++) begin
        pending_lookup[l] = lookup_valid[l];
        if (lookup_valid[l]) begin
          copy_busy[l%2] = 1'b1;
          pending_map[l] = sweeping ? '0 : reference[lookup_group[l]];
        end
      end
      if (reg_req.valid && reg_req.write && address_ok(reg_req) && !sweeping) begin
        for (int l = 0; l < N; l++) begin
          if (lookup_valid[l] && lookup_group[l] == reg_req.addr[12:3]) same_cycle_hits++;
        end
      end
      if (held && !sweeping) begin
        apply(held_req, 1'b0);
        held = 1'b0;
        held_answers++;
      end else if (reg_req.valid && sweeping && address_ok(reg_req)) begin
        held = 1'b1;
        held_req = reg_req;
      end else if (reg_req.valid) begin
        apply(reg_req, copy_busy[0] && copy_busy[1]);
      end

      // Next requests, one lookup per copy and one access every third cycle
      if (random_traffic) begin
        automatic int group_pool = 8 + below(2) * 1000;
        for (int c = 0; c < 2; c++) begin
          automatic int port = c + 2 * below(N / 2);
          for (int l = c; l < N; l += 2) lookup_valid[l] <= 1'b0;
          if (below(100) < lookup_percent) begin
            lookup_valid[port] <= 1'b1;
            lookup_group[port] <= GROUP_W'(below(group_pool));
          end
        end
        access_gap++;
        if (access_gap >= 3 && !access_open && below(2) == 0) begin
          access_gap = 0;
          access_open = 1'b1;
          reg_req <= '{
              valid: 1'b1,
              write: below(100) < write_percent,
              addr: 16'((below(16) << 3) | (below(2) << 2) | (below(50) == 0 ? 1 : 0)),
              wdata: rand32()
          };
        end else begin
          reg_req <= '0;
        end
      end
    end
  end

  // One access from a negedge, then wait for its answer.
  task automatic access(input bit write, input int group, input int half, input logic [31:0] data,
                        output int waited);
    access_open = 1'b1;
    reg_req = '{valid: 1'b1, write: write, addr: 16'((group << 3) | (half << 2)), wdata: data};
    @(negedge clk);
    reg_req = '0;
    @(negedge clk);
    waited = 0;
    while (access_open && waited < 2 * MCAST_GROUPS) begin
      @(negedge clk);
      waited++;
    end
    if (access_open) fail("access never answered");
  endtask

  task automatic lookups_during_clear();
    for (int edge_count = 1; edge_count <= 40; edge_count++) begin
      @(negedge clk);
      lookup_valid[edge_count%N] = 1'b1;
      lookup_group[edge_count%N] = GROUP_W'(edge_count * 7);
      lookup_valid[(edge_count+N-1)%N] = 1'b0;
    end
    @(negedge clk);
    for (int l = 0; l < N; l++) lookup_valid[l] = 1'b0;
  endtask

  initial begin
    automatic int seed = 1;
    automatic int cycles = 20000;
    automatic int waited;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng_state = 32'h2545_f491 ^ seed;
    for (int l = 0; l < N; l++) begin
      lookup_valid[l] = 1'b0;
      lookup_group[l] = '0;
    end
    reg_req = '0;
    access_open = 1'b0;
    access_gap = 0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // A write during the clear waits and is kept, and lookups read empty meanwhile
    lookups_during_clear();
    access(1'b1, 5, 0, 32'h1234_5678, waited);
    if (waited < MCAST_GROUPS - 60) fail($sformatf("write in the clear answered after %0d", waited));
    for (int edge_count = 0; edge_count < N; edge_count++) begin
      lookup_valid[edge_count] = 1'b1;
      lookup_group[edge_count] = 10'd5;
      @(negedge clk);
      lookup_valid[edge_count] = 1'b0;
    end
    access(1'b0, 5, 0, 0, waited);
    if (waited != 0) fail($sformatf("read after the clear waited %0d cycles", waited));

    // Lookup in the cycle of a write, and in the cycle after
    access_open = 1'b1;
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 16'((9 << 3) | 4), wdata: 32'hcafe_f00d};
    lookup_valid[2] = 1'b1;
    lookup_group[2] = 10'd9;
    @(negedge clk);
    reg_req = '0;
    lookup_valid[2] = 1'b0;
    lookup_valid[3] = 1'b1;
    lookup_group[3] = 10'd9;
    @(negedge clk);
    lookup_valid[3] = 1'b0;
    lookup_valid[5] = 1'b1;
    lookup_group[5] = 10'd9;
    @(negedge clk);
    lookup_valid[5] = 1'b0;

    // Read among lookups on both copies
    lookup_valid[0] = 1'b1;
    lookup_group[0] = 10'd9;
    lookup_valid[1] = 1'b1;
    lookup_group[1] = 10'd5;
    access(1'b0, 9, 1, 0, waited);
    lookup_valid[0] = 1'b0;
    lookup_valid[1] = 1'b0;
    if (waited != 0) fail($sformatf("read among lookups waited %0d cycles", waited));

    // A second reset, with a read held through the clear
    @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    repeat (1 + below(MCAST_GROUPS - 8)) @(negedge clk);
    access(1'b0, 9, 1, 0, waited);
    if (held_answers != 2 || writes_done != 2 || lookups_checked < 50)
      fail($sformatf("directed part: %0d held answers, %0d writes, %0d lookups", held_answers,
                     writes_done, lookups_checked));
    repeat (4) @(negedge clk);

    random_traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    random_traffic = 1'b0;
    @(posedge clk);
    for (int l = 0; l < N; l++) lookup_valid[l] <= 1'b0;
    reg_req <= '0;
    repeat (4) @(posedge clk);
    $display(
        "lookups %0d, reads %0d, reads among lookups on both copies %0d, writes %0d, held %0d, write and lookup of one group %0d",
        lookups_checked, reads_checked, reads_among_lookups, writes_done, held_answers,
        same_cycle_hits);
    if (reads_checked < 100 || reads_among_lookups == 0 || same_cycle_hits == 0)
      fail("random part too thin");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
