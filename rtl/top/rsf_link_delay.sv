// Register stages on a direct link that match the central-module latency.
module rsf_link_delay
  import rsf_pkg::*;
#(
    parameter int unsigned STAGES = CM_LATENCY
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    input  rsf_link_beat_t beat_i,
    output rsf_link_beat_t beat_o
);

  // Stages reset to the idle code so the output module sees clean idles, not link errors, after
  // reset.
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  rsf_link_beat_t stage_q[STAGES];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 0; stage < STAGES; stage++) begin
        stage_q[stage] <= IDLE_BEAT;
      end
    end else begin
      stage_q[0] <= beat_i;
      for (int unsigned stage = 1; stage < STAGES; stage++) begin
        stage_q[stage] <= stage_q[stage-1];
      end
    end
  end

  assign beat_o = stage_q[STAGES-1];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial assert (STAGES > 0);

  // Assertions sample rst_ni on the clock for disable iff, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  a_delay :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni, STAGES
  ) |-> beat_o == $past(
      beat_i, STAGES
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
