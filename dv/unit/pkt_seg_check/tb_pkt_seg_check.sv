// Segmenter check, one bench per build, chosen by +build.
module tb_pkt_seg_check;
  import rsf_pkg::*;

  seg_check_bench #(
      .CFG  (RSF_CFG_FULL),
      .PORT (37),
      .BUILD("full")
  ) u_full ();

  seg_check_bench #(
      .CFG  (RSF_CFG_LAYOUT),
      .PORT (6),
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
