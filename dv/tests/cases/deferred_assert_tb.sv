// Two picks where lane 0 requests only what lane 1 left, as in the input arbiter's accept.
module deferred_assert_tb;

  logic            clk = 1'b0;
  logic [1:0][3:0] granted;
  logic [1:0][3:0] eligible;
  logic [1:0][3:0] onehot;
  logic [1:0]      valid;
  logic [3:0]      supported;
  logic [3:0]      after;
  logic [1:0]      ptr;
  int              cycle = 0;
  int              settled_errors = 0;

  // LANES
  // Lane 0 reads lane 1's pick from the same packed net, which is not a loop bit by bit.
  for (genvar j = 0; j < 4; j++) begin : g_bit
    assign eligible[1][j] = granted[1][j];
    assign supported[j]   = onehot[1][j] ? after[j] : 1'b1;
    assign eligible[0][j] = granted[0][j] && supported[j];
  end

  for (genvar l = 0; l < 2; l++) begin : g_lane
    deferred_assert_pick u_pick (
        .req_i   (eligible[l]),
        .ptr_i   (ptr),
        .valid_o (valid[l]),
        .onehot_o(onehot[l])
    );
  end

  // STIMULUS
  always #5 clk = ~clk;

  always_ff @(posedge clk) begin
    granted <= 8'($urandom);
    after   <= 4'($urandom);
    ptr     <= 2'($urandom);
    cycle   <= cycle + 1;
  end

  // SETTLED CHECK
  // The same rule sampled half a cycle later never fails, so the design itself is sound.
  always @(negedge clk) begin
    for (int l = 0; l < 2; l++) begin
      if (valid[l] != (onehot[l] != '0)) settled_errors++;
    end
    if (cycle == 1000) begin
      $display("settled mismatches %0d", settled_errors);
      $finish;
    end
  end

endmodule
