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
  logic [MAX_PORTS-1:0] reference[MCAST_GROUPS];
  bit cleared;  // the sweep has ended
  bit pending_lookup[N];
  logic [MAX_PORTS-1:0] pending_map[N];
  bit pending_access;
  bit pending_error;
  bit pending_read;
  logic [31:0] pending_data;
  int access_gap;
  int lookup_percent = 60;
  int write_percent = 50;
  bit random_traffic = 1'b0;
  int lookups_checked;
  int reads_checked;
  int reads_refused;
  int writes_done;
  int same_cycle_hits;

  always @(posedge clk) begin
    if (rst_n) begin
      automatic bit copy_busy[2] = '{1'b0, 1'b0};

      // Answers due this cycle
      for (int l = 0; l < N; l++) begin
        if (pending_lookup[l]) begin
          lookups_checked++;
          if (lookup_map[l] != pending_map[l])
            fail($sformatf("port %0d map %h, expected %h", l, lookup_map[l], pending_map[l]));
        end
      end
      if (pending_access) begin
        if (!reg_rsp.ready) fail("no answer one cycle after the request");
        if (reg_rsp.error != pending_error)
          fail($sformatf("error is %0d, expected %0d", reg_rsp.error, pending_error));
        if (pending_read && !pending_error) begin
          reads_checked++;
          if (reg_rsp.rdata != pending_data) fail("read data wrong");
        end
      end

      // Requests of this cycle, with the expected answers
      for (int l = 0; l < N; l++) begin
        pending_lookup[l] = lookup_valid[l];
        if (lookup_valid[l]) begin
          copy_busy[l%2] = 1'b1;
          pending_map[l] = cleared ? reference[lookup_group[l]] : '0;
        end
      end
      pending_access = reg_req.valid;
      pending_read   = reg_req.valid && !reg_req.write;
      pending_error  = 1'b0;
      if (reg_req.valid) begin
        automatic int group = int'(reg_req.addr[12:3]);
        automatic int half = int'(reg_req.addr[2]);
        if (!cleared || reg_req.addr[15:13] != '0 || reg_req.addr[1:0] != '0) begin
          pending_error = 1'b1;
        end else if (reg_req.write) begin
          for (int l = 0; l < N; l++) begin
            if (lookup_valid[l] && int'(lookup_group[l]) == group) same_cycle_hits++;
          end
          reference[group][32*half+:32] = reg_req.wdata;
          writes_done++;
        end else begin
          pending_data = reference[group][32*half+:32];
          if (copy_busy[0] && copy_busy[1]) begin
            pending_error = 1'b1;
            reads_refused++;
          end
        end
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
        if (access_gap >= 3 && below(2) == 0) begin
          access_gap = 0;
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

  initial begin
    automatic int seed = 1;
    automatic int cycles = 20000;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("cycles=%d", cycles));
    rng_state = 32'h2545_f491 ^ seed;
    for (int l = 0; l < N; l++) begin
      lookup_valid[l]   = 1'b0;
      lookup_group[l]   = '0;
      pending_lookup[l] = 1'b0;
    end
    reg_req = '0;
    cleared = 1'b0;
    pending_access = 1'b0;
    access_gap = 0;
    for (int g = 0; g < MCAST_GROUPS; g++) reference[g] = '0;

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Through the sweep every lookup reads empty and every access is refused
    for (int edge_count = 1; edge_count <= MCAST_GROUPS; edge_count++) begin
      @(negedge clk);
      lookup_valid[edge_count%N] = 1'b1;
      lookup_group[edge_count%N] = GROUP_W'(edge_count);
      lookup_valid[(edge_count+N-1)%N] = 1'b0;
      reg_req = (edge_count % 8 == 0 || edge_count == MCAST_GROUPS) ?
      '{valid: 1'b1, write: edge_count % 16 == 0, addr: 16'(edge_count << 3), wdata: '1}
      : '0;
    end
    @(negedge clk);
    for (int l = 0; l < N; l++) lookup_valid[l] = 1'b0;
    cleared = 1'b1;
    // First cycle after the sweep
    reg_req = '{valid: 1'b1, write: 1'b1, addr: 16'(5 << 3), wdata: 32'h1234_5678};
    @(negedge clk);
    reg_req = '0;
    @(negedge clk);
    // Lookup in the cycle of a write, and in the cycle after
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
    if (lookups_checked < MCAST_GROUPS + 2 || writes_done != 2)
      fail($sformatf(
           "directed part checked %0d lookups and %0d writes", lookups_checked, writes_done));

    @(negedge clk);
    random_traffic = 1'b1;
    repeat (cycles) @(posedge clk);
    random_traffic = 1'b0;
    @(posedge clk);
    for (int l = 0; l < N; l++) lookup_valid[l] <= 1'b0;
    reg_req <= '0;
    repeat (4) @(posedge clk);
    $display(
        "lookups %0d, reads %0d, reads refused %0d, writes %0d, write and lookup of one group %0d",
        lookups_checked, reads_checked, reads_refused, writes_done, same_cycle_hits);
    if (reads_checked == 0 || reads_refused == 0 || same_cycle_hits == 0)
      fail("random part too thin");
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
