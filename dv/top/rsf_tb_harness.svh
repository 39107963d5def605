`ifdef RSF_TB_LAYOUT
  localparam rsf_cfg_t CFG = RSF_CFG_LAYOUT;
`else
  localparam rsf_cfg_t CFG = RSF_CFG_FULL;
`endif

  // ---------------------------------------------------------------- CLOCK
  logic clk;
  logic rst_n;
  initial begin
    clk   = 1'b0;
    // A real falling edge resets every flop before the first clock edge.
    rst_n = 1'b1;
    #0.1 rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------- APB DRIVER
  logic psel;
  logic penable;
  logic pwrite;
  logic [23:0] paddr;
  logic [31:0] pwdata;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;

  // APB inputs change at the falling edge and pready is sampled just before
  // the rising edge, clear of the edge where the fabric samples and answers.
  task automatic apb_access(input bit write, input logic [23:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit error);
    int wait_cycles = 0;
    @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = wdata;
    @(negedge clk);
    penable = 1'b1;
    #0.9;
    while (!pready && wait_cycles < 64) begin
      @(negedge clk);
      #0.9;
      wait_cycles++;
    end
    rdata = prdata;
    error = pslverr || !pready;
    if (!pready) monitor_error($sformatf("APB access to %06x got no pready", addr));
    @(negedge clk);
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [23:0] addr, input logic [31:0] data);
    logic [31:0] unused;
    bit error;
    apb_access(1'b1, addr, data, unused, error);
    if (error) monitor_error($sformatf("APB write to %06x failed", addr));
  endtask

  task automatic apb_read(input logic [23:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, 32'h0, data, error);
    if (error) monitor_error($sformatf("APB read of %06x failed", addr));
  endtask

  task automatic apb_idle();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
  endtask

  // ---------------------------------------------------------------- RESET
  task automatic apply_reset(int cycles);
    assert_reset();
    repeat (cycles) @(posedge clk);
    release_reset();
  endtask

  // ---------------------------------------------------------------- RUN ARGUMENTS
  int run_scale = 1;  // +quick divides the run lengths by 10

  function automatic int scaled(int length);
    return run_scale > 1 ? (length + run_scale - 1) / run_scale : length;
  endfunction

  function automatic void read_run_args(output string name, output int seed);
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if ($test$plusargs("quick")) run_scale = 10;
  endfunction
