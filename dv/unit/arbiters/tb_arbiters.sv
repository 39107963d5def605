// Arbiter unit test: the full build, or the layout build with +layout.
module tb_arbiters;
  import rsf_pkg::*;

  localparam time CLOCK_PERIOD = 10;

  logic clk;
  logic layout;
  logic full_done;
  logic layout_done;
  int   full_errors;
  int   layout_errors;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  initial layout = $test$plusargs("layout");

  arb_bench #(
      .CFG(RSF_CFG_FULL)
  ) u_full (
      .clk   (clk),
      .active(!layout),
      .done  (full_done),
      .errors(full_errors)
  );

  arb_bench #(
      .CFG(RSF_CFG_LAYOUT)
  ) u_layout (
      .clk   (clk),
      .active(layout),
      .done  (layout_done),
      .errors(layout_errors)
  );

  initial begin
    int errors;
    wait (full_done || layout_done);
    errors = layout ? layout_errors : full_errors;
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
