  // ---------------------------------------------------------------- FAILURES
  int errors = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) $display("ERROR %s at cycle %0d: %s", BUILD, cycle, message);
  endfunction

  task automatic finish_run();
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  // ---------------------------------------------------------------- RUN
  // Both builds are elaborated in one binary, and +build picks the bench that runs.
  function automatic bit build_chosen();
    string build = "full";
    void'($value$plusargs("build=%s", build));
    return build == BUILD;
  endfunction

  task automatic start_run(output int packets);
    int seed = 1;
    packets = 200;
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("packets=%d", packets));
    active = 1'b1;
    if (pkt_model_check() != 0) fail("packet model self-check");
    pkt_init(seed, CFG.modules, CFG.ports_per_module, MAX_BYTES);
    pkt_keep_frames(1);
  endtask

  // ---------------------------------------------------------------- REGISTERS
  task automatic access(bit write, int offset, logic [31:0] wdata, output logic [31:0] data,
                        output bit error);
    @(posedge clk);
    reg_req <= '{valid: 1'b1, write: write, addr: 16'(offset), wdata: wdata};
    @(posedge clk);
    reg_req <= '0;
    @(posedge clk);
    if (!reg_rsp.ready) fail($sformatf("no register answer at offset %0h", offset));
    data  = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask
