// Reassembly check, one bench per build, chosen by +build.
module tb_pkt_reasm_check;
  import rsf_pkg::*;

  reasm_check_bench #(
      .CFG  (RSF_CFG_FULL),
      .PORT (21),
      .BUILD("full")
  ) u_full ();

  reasm_check_bench #(
      .CFG  (RSF_CFG_LAYOUT),
      .PORT (13),
      .BUILD("layout")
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
