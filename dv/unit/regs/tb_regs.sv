// Runs the register tests on the full and the layout build side by side.
module tb_regs;
  import rsf_pkg::*;

  localparam int unsigned MAX_CYCLES = 200000;
  localparam int MIN_CHECKS = 1000;

  logic clk;
  logic done_full;
  logic done_layout;
  int   errors_full;
  int   errors_layout;
  int   checks_full;
  int   checks_layout;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  regs_harness #(
      .CFG (RSF_CFG_FULL),
      .NAME("full")
  ) u_full (
      .clk_i   (clk),
      .done_o  (done_full),
      .errors_o(errors_full),
      .checks_o(checks_full)
  );

  regs_harness #(
      .CFG (RSF_CFG_LAYOUT),
      .NAME("layout")
  ) u_layout (
      .clk_i   (clk),
      .done_o  (done_layout),
      .errors_o(errors_layout),
      .checks_o(checks_layout)
  );

  initial begin
    automatic int cycles = 0;
    // The done flags start random, so they are read only after the harnesses have cleared them.
    @(posedge clk);
    // Case equality, because both flags are X until the harnesses start.
    while (!(done_full === 1'b1 && done_layout === 1'b1) && cycles < MAX_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    if (!(done_full === 1'b1 && done_layout === 1'b1)) begin
      $display("TEST FAILED: timeout after %0d cycles", cycles);
    end else if (errors_full != 0 || errors_layout != 0) begin
      $display("TEST FAILED: %0d errors in the full build, %0d in the layout build", errors_full,
               errors_layout);
    end else if (checks_full < MIN_CHECKS || checks_layout < MIN_CHECKS) begin
      $display("TEST FAILED: only %0d and %0d checks ran", checks_full, checks_layout);
    end else begin
      $display(
          "TEST PASSED: register, fault manager, injector and slot timer checks, %0d and %0d checks in %0d cycles",
          checks_full, checks_layout, cycles);
    end
    $finish;
  end

endmodule
