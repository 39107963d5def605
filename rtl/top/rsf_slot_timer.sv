// Free-running slot phase and slot number shared by every unit.
module rsf_slot_timer
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [       1:0] phase_o,
    output logic [SLOT_W-1:0] slot_o
);

  localparam int unsigned PHASE_W = $clog2(SLOT_CYCLES);
  localparam int unsigned TIMER_W = SLOT_W + PHASE_W;

  // Phase and slot form one counter, so the slot advances exactly when the phase wraps to 0.
  logic [TIMER_W-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign phase_o = count_q[PHASE_W-1:0];
  assign slot_o  = count_q[TIMER_W-1:PHASE_W];

  // ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (CFG.modules > 0);
    assert (SLOT_CYCLES == 4);
  end

  // Assertions sample rst_ni on the clock for disable iff, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  a_phase_steps :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) |-> phase_o == 2'($past(
      phase_o
  ) + 1'b1));
  a_slot_at_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      slot_o
  ) |-> phase_o == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
