// Restart sequencer for one kind of module: out of service, drain, own reset, back in service.
module rsf_module_restart #(
    parameter int unsigned MODULES = 8,
    parameter int unsigned DRAIN_SLOTS = 8,  // slots out of service before the reset
    parameter bit WAIT_DRAINED = 1'b0,  // also wait for a drained slot
    localparam int unsigned RESET_SLOTS = 2,
    localparam int unsigned STEP_W = $clog2(DRAIN_SLOTS + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               boundary_i,     // last cycle of a slot
    input  logic [MODULES-1:0] start_i,
    input  logic [MODULES-1:0] drained_i,
    output logic [MODULES-1:0] restart_o,      // running, or starting in this cycle
    output logic [MODULES-1:0] active_o,       // running
    output logic [MODULES-1:0] run_o,          // not held in reset
    output logic [MODULES-1:0] reset_start_o,
    output logic [MODULES-1:0] done_o
);

  typedef enum logic [1:0] {
    StIdle,
    StDrain,
    StReset
  } state_e;

  for (genvar m = 0; m < MODULES; m++) begin : g_module
    state_e state_q;
    logic [STEP_W-1:0] step_q;
    logic [STEP_W-1:0] step_next;
    logic slot_drained_q;  // drained in every cycle of the slot so far
    logic slot_drained;
    logic drain_over;
    logic active_q;
    logic run_q;

    assign restart_o[m] = active_q || start_i[m];
    assign active_o[m] = active_q;
    assign run_o[m] = run_q;

    // DRAIN TEST
    assign slot_drained = slot_drained_q && drained_i[m];
    assign step_next = (step_q == STEP_W'(DRAIN_SLOTS)) ? step_q : step_q + 1'b1;
    assign drain_over = step_next == STEP_W'(DRAIN_SLOTS) && (!WAIT_DRAINED || slot_drained);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_drained_q <= 1'b1;
      end else begin
        slot_drained_q <= boundary_i || slot_drained;
      end
    end

    // STEPS
    assign reset_start_o[m] = boundary_i && state_q == StDrain && drain_over;
    assign done_o[m] = boundary_i && state_q == StReset && step_q == STEP_W'(RESET_SLOTS - 1);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q  <= StIdle;
        step_q   <= '0;
        active_q <= 1'b0;
        run_q    <= 1'b1;
      end else begin
        if (start_i[m] && !active_q) begin
          active_q <= 1'b1;
        end
        if (boundary_i) begin
          unique case (state_q)
            StIdle: begin
              if (restart_o[m]) begin
                state_q <= StDrain;
                step_q  <= '0;
              end
            end
            StDrain: begin
              step_q <= step_next;
              if (drain_over) begin
                state_q <= StReset;
                step_q  <= '0;
                run_q   <= 1'b0;
              end
            end
            StReset: begin
              step_q <= step_q + 1'b1;
              if (done_o[m]) begin
                state_q  <= StIdle;
                run_q    <= 1'b1;
                active_q <= 1'b0;
              end
            end
            default: state_q <= StIdle;
          endcase
        end
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_reset_only_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (~run_o & ~active_o) == '0);
  a_done_while_active :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (done_o & ~active_o) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
