// One combinational step of the reflected CRC-32 over BYTES bytes, data_i[7:0] first.
module rsf_crc32 #(
    parameter int unsigned BYTES = 32
) (
    input  logic [       31:0] crc_i,
    input  logic [8*BYTES-1:0] data_i,
    output logic [       31:0] crc_o
);

  // Kept as its own simulation class so every instance shares one copy of the XOR network.
  /* verilator no_inline_module */

  localparam int unsigned STATE_W = 32;
  localparam int unsigned DATA_W = 8 * BYTES;
  localparam int unsigned INPUT_W = DATA_W + STATE_W;
  localparam logic [STATE_W-1:0] POLYNOMIAL = 32'hEDB88320;

  // TAP TABLE
  // Runs the bit-serial register symbolically, with data bit k entering k-th, and records for
  // every state bit which bits of {data_i, crc_i} it depends on.
  function automatic logic [STATE_W-1:0][INPUT_W-1:0] crc_taps();
    logic [STATE_W-1:0][INPUT_W-1:0] state;
    logic [INPUT_W-1:0] feedback;
    for (int unsigned bit_index = 0; bit_index < STATE_W; bit_index++) begin
      state[bit_index] = INPUT_W'(1) << bit_index;
    end
    for (int unsigned data_index = 0; data_index < DATA_W; data_index++) begin
      feedback = state[0];
      feedback[STATE_W+data_index] ^= 1'b1;
      for (int unsigned bit_index = 0; bit_index < STATE_W - 1; bit_index++) begin
        state[bit_index] = state[bit_index+1] ^ (POLYNOMIAL[bit_index] ? feedback : '0);
      end
      state[STATE_W-1] = POLYNOMIAL[STATE_W-1] ? feedback : '0;
    end
    return state;
  endfunction

  localparam logic [STATE_W-1:0][INPUT_W-1:0] TAPS = crc_taps();

  // UPDATE
  logic [INPUT_W-1:0] update_input;

  assign update_input = {data_i, crc_i};

  for (genvar bit_index = 0; bit_index < STATE_W; bit_index++) begin : g_state
    assign crc_o[bit_index] = ^(update_input & TAPS[bit_index]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  if (BYTES < 1) begin : g_width_check
    $error("rsf_crc32 needs BYTES of at least 1");
  end
`endif

endmodule
