// Derived reset of one module: the fabric reset gated by a run flag, released on the clock.
module rsf_reset_gate (
    input  logic clk_i,
    input  logic rst_ni,  // synchronized fabric reset
    input  logic run_i,   // low holds the module in reset
    output logic rst_no
);

  logic gate_n;
  logic released;

  // Both inputs come from flops on clk_i, so a single release stage is enough and the
  // module is out of reset one cycle after the later of the two rises.
  assign gate_n = rst_ni && run_i;

  rsf_reset_sync #(
      .STAGES(1)
  ) u_release (
      .clk_i (clk_i),
      .rst_ni(gate_n),
      .rst_no(released)
  );

  // The gate itself also holds the output, so the reset is low from time 0 in simulation,
  // where a clear that is low from the start has no edge and leaves the stage at its
  // power-up value until the first clock.
  assign rst_no = gate_n && released;

endmodule
