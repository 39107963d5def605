// Ingress port testbench top, one bench per build, chosen by +build.
module tb_ingress_port;
  import rsf_pkg::*;

  ingress_bench #(
      .CFG  (RSF_CFG_FULL),
      .BUILD("full")
  ) u_full ();

  ingress_bench #(
      .CFG  (RSF_CFG_LAYOUT),
      .BUILD("layout")
  ) u_layout ();

  ingress_bench #(
      .CFG   (RSF_CFG_LAYOUT),
      .PACKET(1'b1),
      .BUILD ("packet")
  ) u_packet ();

  initial begin
    automatic string build = "full";
    void'($value$plusargs("build=%s", build));
    if (build != "full" && build != "layout" && build != "packet") begin
      $display("TEST FAILED: unknown build %s", build);
      $finish;
    end
    #4000000;
    $display("TEST FAILED: timeout");
    $finish;
  end

endmodule
