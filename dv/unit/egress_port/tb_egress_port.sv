// Egress port testbench top, one bench per build, chosen by +build.
module tb_egress_port;
  import rsf_pkg::*;

  egress_bench #(
      .CFG    (RSF_CFG_FULL),
      .PORT_UT(21),
      .BUILD  ("full")
  ) u_full ();

  egress_bench #(
      .CFG    (RSF_CFG_LAYOUT),
      .PORT_UT(13),
      .BUILD  ("layout")
  ) u_layout ();

  initial begin
    automatic string build = "full";
    void'($value$plusargs("build=%s", build));
    if (build != "full" && build != "layout") begin
      $display("TEST FAILED: unknown build %s", build);
      $finish;
    end
    #4000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
