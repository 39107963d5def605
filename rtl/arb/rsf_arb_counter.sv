// Saturating 32-bit event counter, cleared by a register write.
module rsf_arb_counter #(
    parameter int unsigned INC_W = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             clear_i,
    input  logic [INC_W-1:0] inc_i,
    output logic [     31:0] value_o
);

  localparam int unsigned COUNTER_W = 32;

  logic [COUNTER_W:0] sum;

  assign sum = {1'b0, value_o} + (COUNTER_W + 1)'(inc_i);

  // A clear and an increment in one cycle keep the increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_o <= '0;
    end else if (clear_i) begin
      value_o <= COUNTER_W'(inc_i);
    end else if (sum[COUNTER_W]) begin
      value_o <= '1;
    end else begin
      value_o <= sum[COUNTER_W-1:0];
    end
  end

endmodule
