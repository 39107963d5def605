// Round-robin pick of the first requester at or after a pointer, wrapping.
module rsf_rr_pick #(
    parameter  int unsigned N       = 8,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [      N-1:0] req_i,
    input  logic [INDEX_W-1:0] ptr_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [      N-1:0] onehot_o
);

  // LOWEST SET BIT
  // A prefix OR in log2(N) levels marks every bit that has a request below it.
  function automatic logic [N-1:0] lowest_set(logic [N-1:0] vector);
    logic [N-1:0] below = N'({vector, 1'b0});
    for (int unsigned span = 1; span < N; span *= 2) begin
      below |= below << span;
    end
    return vector & ~below;
  endfunction

  function automatic logic [INDEX_W-1:0][N-1:0] index_masks();
    logic [INDEX_W-1:0][N-1:0] masks = '0;
    for (int unsigned index = 0; index < N; index++) begin
      for (int unsigned bit_index = 0; bit_index < INDEX_W; bit_index++) begin
        masks[bit_index][index] = index[bit_index];
      end
    end
    return masks;
  endfunction

  localparam logic [INDEX_W-1:0][N-1:0] INDEX_MASK = index_masks();

  // PRIORITY MASK
  logic [N-1:0] at_or_after;
  logic [N-1:0] masked_req;

  for (genvar index = 0; index < N; index++) begin : g_mask
    assign at_or_after[index] = 32'(ptr_i) <= index;
  end

  assign masked_req = req_i & at_or_after;

  // PICK
  assign onehot_o = (masked_req != '0) ? lowest_set(masked_req) : lowest_set(req_i);
  assign valid_o = req_i != '0;

  for (genvar bit_index = 0; bit_index < INDEX_W; bit_index++) begin : g_encode
    assign index_o[bit_index] = |(onehot_o & INDEX_MASK[bit_index]);
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  always_comb begin
    assert final ($onehot0(onehot_o));
    assert final (valid_o == (onehot_o != '0));
    assert final ((onehot_o & ~req_i) == '0);
    assert final (!valid_o || onehot_o[index_o]);
  end
`endif

endmodule
