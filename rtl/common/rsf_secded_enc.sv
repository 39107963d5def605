// Extended Hamming check bits for single error correction and double error detection.
module rsf_secded_enc #(
    parameter  int unsigned DATA_W  = 320,
    localparam int unsigned CHECK_W = hamming_bits(DATA_W) + 1
) (
    input  logic [ DATA_W-1:0] data_i,
    output logic [CHECK_W-1:0] check_o
);

  // Kept as its own simulation class so every instance shares one copy of the XOR network.
  /* verilator no_inline_module */

  // Check bit j (j < CHECK_W - 1) sits at codeword position 2**j and covers every data bit whose
  // position has bit j set. Data bits fill the other positions from 3 upwards in index order.
  // check_o[CHECK_W-1] is the parity over the whole codeword.

  localparam int unsigned HAMMING_W = CHECK_W - 1;

  // CODE CONSTRUCTION
  function automatic int unsigned hamming_bits(int unsigned width);
    int unsigned bits = 0;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits;
  endfunction

  function automatic logic [HAMMING_W-1:0][DATA_W-1:0] cover_masks();
    logic [HAMMING_W-1:0][DATA_W-1:0] masks = '0;
    int unsigned position = 2;
    for (int unsigned index = 0; index < DATA_W; index++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
        masks[bit_index][index] = position[bit_index];
      end
    end
    return masks;
  endfunction

  // A data bit enters the overall parity once directly and once per check bit covering it, so
  // the overall parity taps exactly the data bits covered by an even number of check bits.
  function automatic logic [DATA_W-1:0] parity_mask(logic [HAMMING_W-1:0][DATA_W-1:0] masks);
    logic [DATA_W-1:0] mask = '1;
    for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
      mask ^= masks[bit_index];
    end
    return mask;
  endfunction

  localparam logic [HAMMING_W-1:0][DATA_W-1:0] COVER = cover_masks();
  localparam logic [DATA_W-1:0] PARITY_COVER = parity_mask(COVER);

  // CHECK BITS
  for (genvar bit_index = 0; bit_index < HAMMING_W; bit_index++) begin : g_hamming
    assign check_o[bit_index] = ^(data_i & COVER[bit_index]);
  end

  assign check_o[HAMMING_W] = ^(data_i & PARITY_COVER);

  // ASSERTIONS
`ifndef SYNTHESIS
  if (DATA_W < 1) begin : g_width_check
    $error("rsf_secded_enc needs DATA_W of at least 1");
  end
`endif

endmodule
