// Unsigned remainder at its useful width. The stock mapping builds a divider as wide as the
// widest port, so an index reduced modulo a constant with a 32-bit result (as in a wrapped
// array index) turns into a full 32-bit divider. The remainder is below the divisor, and the
// dividend bits that are constant zero add nothing, so both are dropped before mapping.
(* techmap_celltype = "$mod" *)
module _80_narrow_mod (
    A,
    B,
    Y
);
  parameter A_SIGNED = 0;
  parameter B_SIGNED = 0;
  parameter A_WIDTH = 1;
  parameter B_WIDTH = 1;
  parameter Y_WIDTH = 1;
  parameter _TECHMAP_CONSTMSK_A_ = 0;
  parameter _TECHMAP_CONSTVAL_A_ = 0;

  input [A_WIDTH-1:0] A;
  input [B_WIDTH-1:0] B;
  output [Y_WIDTH-1:0] Y;

  // Dividend width without its constant-zero top bits
  function integer used_width;
    input integer width;
    input [A_WIDTH-1:0] mask;
    input [A_WIDTH-1:0] value;
    integer bit_index;
    begin
      used_width = 0;
      for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
        if (!mask[bit_index] || value[bit_index]) begin
          used_width = bit_index + 1;
        end
      end
      if (used_width == 0) begin
        used_width = 1;
      end
    end
  endfunction

  localparam A_USED = used_width(A_WIDTH, _TECHMAP_CONSTMSK_A_, _TECHMAP_CONSTVAL_A_);
  localparam R_WIDTH = (A_USED < B_WIDTH) ? A_USED : B_WIDTH;

  wire _TECHMAP_FAIL_ = A_SIGNED || B_SIGNED || (A_USED == A_WIDTH && R_WIDTH >= Y_WIDTH);

  wire [R_WIDTH-1:0] remainder;

  \$mod #(
      .A_SIGNED(0),
      .B_SIGNED(0),
      .A_WIDTH (A_USED),
      .B_WIDTH (B_WIDTH),
      .Y_WIDTH (R_WIDTH)
  ) _TECHMAP_REPLACE_ (
      .A(A[A_USED-1:0]),
      .B(B),
      .Y(remainder)
  );

  assign Y = remainder;
endmodule
