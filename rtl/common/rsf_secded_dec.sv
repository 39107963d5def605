// Extended Hamming decoder that corrects one flipped bit and flags two.
module rsf_secded_dec #(
    parameter  int unsigned DATA_W  = 320,
    localparam int unsigned CHECK_W = hamming_bits(DATA_W) + 1
) (
    input  logic [ DATA_W-1:0] data_i,
    input  logic [CHECK_W-1:0] check_i,
    output logic [ DATA_W-1:0] data_o,
    output logic               single_o,
    output logic               double_o
);

  // Kept as its own simulation class so every instance shares one copy of the XOR network.
  /* verilator no_inline_module */

  localparam int unsigned HAMMING_W = CHECK_W - 1;
  localparam int unsigned CODE_W = DATA_W + HAMMING_W;  // highest used codeword position

  // CODE CONSTRUCTION
  function automatic int unsigned hamming_bits(int unsigned width);
    int unsigned bits = 0;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits;
  endfunction

  // SYNDROME
  logic [CHECK_W-1:0] expected_check;
  logic [HAMMING_W-1:0] syndrome;
  logic parity_error;
  logic syndrome_zero;
  logic syndrome_in_code;
  logic unused_expected_parity;

  rsf_secded_enc #(
      .DATA_W(DATA_W)
  ) u_encoder (
      .data_i (data_i),
      .check_o(expected_check)
  );

  assign syndrome = expected_check[HAMMING_W-1:0] ^ check_i[HAMMING_W-1:0];
  // The flat parity over the received word is shallower than one built from the syndrome.
  assign parity_error = ^{data_i, check_i};
  assign unused_expected_parity = expected_check[HAMMING_W];
  assign syndrome_zero = syndrome == '0;
  assign syndrome_in_code = 32'(syndrome) <= CODE_W;

  // VERDICT
  // An odd parity error whose syndrome points past the codeword cannot be one flip, so it is
  // reported as uncorrectable.
  assign single_o = parity_error && syndrome_in_code;
  assign double_o = syndrome_zero ? 1'b0 : (!parity_error || !syndrome_in_code);

  // CORRECTION
  // The flip is placed in codeword positions and the data segments between the check-bit
  // positions are taken out as slices, so simulation works on words rather than single bits.
  logic [CODE_W:0] flip_code;
  logic [DATA_W-1:0] flip_data;
  logic unused_flip_checks;

  assign flip_code = (CODE_W + 1)'(parity_error) << syndrome;

  for (genvar segment = 1; segment < HAMMING_W; segment++) begin : g_segment
    localparam int unsigned LOW = (1 << segment) + 1;
    localparam int unsigned HIGH = ((2 << segment) - 1 < CODE_W) ? (2 << segment) - 1 : CODE_W;
    assign flip_data[HIGH-segment-2 : LOW-segment-2] = flip_code[HIGH:LOW];
  end

  assign data_o = data_i ^ flip_data;

  always_comb begin
    unused_flip_checks = flip_code[0];
    for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
      unused_flip_checks ^= flip_code[1<<bit_index];
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    assert final (!(single_o && double_o));
  end
`endif

endmodule
