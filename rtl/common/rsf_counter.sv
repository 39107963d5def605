// Saturating 32-bit event counter with clear by register write.
module rsf_counter #(
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned STEP_W = 1
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              clear_i,
    input  logic [STEP_W-1:0] step_i,
    output logic [ WIDTH-1:0] value_o
);

  localparam logic [WIDTH-1:0] ALL_ONES = '1;

  logic [WIDTH:0] sum;

  assign sum = {1'b0, value_o} + (WIDTH + 1)'(step_i);

  // A clear and an increment in the same cycle leave the increment.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_o <= '0;
    end else if (clear_i) begin
      value_o <= WIDTH'(step_i);
    end else if (sum[WIDTH]) begin
      value_o <= ALL_ONES;
    end else begin
      value_o <= sum[WIDTH-1:0];
    end
  end

endmodule
