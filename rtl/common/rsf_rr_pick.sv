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

  function automatic logic [INDEX_W-1:0] encode(logic [N-1:0] onehot);
    logic [INDEX_W-1:0] index;
    for (int unsigned bit_index = 0; bit_index < INDEX_W; bit_index++) begin
      index[bit_index] = |(onehot & INDEX_MASK[bit_index]);
    end
    return index;
  endfunction

  // PICK
  // Outputs and checks share one process. Verilator evaluates a deferred assertion at once and
  // does not flush it when the process runs again, so a check in a process of its own can fail
  // on outputs that have not settled (two picks feeding each other through one packed net).
  logic [N-1:0] at_or_after;
  logic [N-1:0] masked_req;

  always_comb begin
    for (int unsigned index = 0; index < N; index++) begin
      at_or_after[index] = 32'(ptr_i) <= index;
    end
    masked_req = req_i & at_or_after;
    onehot_o = (masked_req != '0) ? lowest_set(masked_req) : lowest_set(req_i);
    valid_o = req_i != '0;
    index_o = encode(onehot_o);

`ifndef SYNTHESIS
    assert final ($onehot0(onehot_o));
    assert final (valid_o == (onehot_o != '0));
    assert final ((onehot_o & ~req_i) == '0);
    assert final (!valid_o || onehot_o[index_o]);
`endif
  end

endmodule
