// Segmenter bring-up testbench top, one bench per build, chosen by +build.
module tb_pkt_segmenter;
  import rsf_pkg::*;

  pkt_segmenter_bench #(
      .CFG  (RSF_CFG_FULL),
      .BUILD("full")
  ) u_full ();

  pkt_segmenter_bench #(
      .CFG  (RSF_CFG_LAYOUT),
      .BUILD("layout")
  ) u_layout ();

  initial begin
    automatic string build = "full";
    void'($value$plusargs("build=%s", build));
    if (build != "full" && build != "layout") begin
      $display("TEST FAILED: unknown build %s", build);
      $finish;
    end
    #20000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
