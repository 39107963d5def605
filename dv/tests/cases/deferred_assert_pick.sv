// Round-robin pick of four requesters with a deferred check of its outputs.
module deferred_assert_pick (
    input  logic [3:0] req_i,
    input  logic [1:0] ptr_i,
    output logic       valid_o,
    output logic [3:0] onehot_o
);

  logic [3:0] masked_req;

  assign masked_req = req_i & (4'hf << ptr_i);
  assign onehot_o   = (masked_req != '0) ? masked_req & -masked_req : req_i & -req_i;
  assign valid_o    = req_i != '0;

  always_comb begin
    assert final (valid_o == (onehot_o != '0))
    else $error("req %b masked %b onehot %b valid %b", req_i, masked_req, onehot_o, valid_o);
  end

endmodule
