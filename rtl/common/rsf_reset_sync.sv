// Reset synchronizer that asserts at once and releases on the clock after its flops.
module rsf_reset_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [STAGES-1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= STAGES'({sync_q, 1'b1});
    end
  end

  assign rst_no = sync_q[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (STAGES >= 1);

  // A reset that is low from time 0 has no falling edge, so the flops keep their power-up
  // values until the first rising edge, and the checks start after it. The assertions sample
  // rst_ni on the clock, which is what Verilator reports as a mixed use.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i) begin
    checks_on <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  a_assert_at_once :
  assert property (@(posedge clk_i) checks_on && !rst_ni |-> !rst_no);
  a_release_after_stages :
  assert property (@(posedge clk_i) checks_on && $rose(rst_no) |-> $past(rst_ni, STAGES));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
