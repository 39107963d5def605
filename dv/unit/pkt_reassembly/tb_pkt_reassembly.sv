// Reassembly bring-up testbench top, one bench per build, chosen by +build.
module tb_pkt_reassembly;
  import rsf_pkg::*;

  pkt_reassembly_bench #(
      .CFG    (RSF_CFG_FULL),
      .PORT_UT(45),
      .BUILD  ("full")
  ) u_full ();

  pkt_reassembly_bench #(
      .CFG    (RSF_CFG_LAYOUT),
      .PORT_UT(6),
      .BUILD  ("layout")
  ) u_layout ();

  initial begin
    automatic string build = "full";
    void'($value$plusargs("build=%s", build));
    if (build != "full" && build != "layout") begin
      $display("TEST FAILED: unknown build %s", build);
      $finish;
    end
    #40000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
