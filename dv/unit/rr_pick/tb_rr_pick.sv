// Exhaustive check of rsf_rr_pick against a serial reference for several sizes.
module tb_rr_pick;

  localparam int unsigned SIZE_COUNT = 6;
  localparam int unsigned SIZES[SIZE_COUNT] = '{8, 4, 1, 3, 5, 16};

  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned finished = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s", message);
  endtask

  for (genvar size_index = 0; size_index < SIZE_COUNT; size_index++) begin : g_size
    localparam int unsigned N = SIZES[size_index];
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;

    logic [      N-1:0] req;
    logic [INDEX_W-1:0] ptr;
    logic               valid;
    logic [INDEX_W-1:0] index;
    logic [      N-1:0] onehot;

    rsf_rr_pick #(
        .N(N)
    ) u_pick (
        .req_i   (req),
        .ptr_i   (ptr),
        .valid_o (valid),
        .index_o (index),
        .onehot_o(onehot)
    );

    // Walks N places from the pointer. A pointer at or past N starts the walk at 0.
    function automatic int reference_pick(logic [N-1:0] requests, int unsigned pointer);
      int unsigned start = (pointer < N) ? pointer : 0;
      for (int unsigned step = 0; step < N; step++) begin
        if (requests[(start+step)%N]) return int'((start + step) % N);
      end
      return -1;
    endfunction

    initial begin
      int expected;
      for (int unsigned pointer = 0; pointer < (1 << INDEX_W); pointer++) begin
        for (longint unsigned pattern = 0; pattern < (64'(1) << N); pattern++) begin
          req = N'(pattern);
          ptr = INDEX_W'(pointer);
          #1;
          checks++;
          expected = reference_pick(req, pointer);
          if (expected < 0) begin
            if (valid || onehot != '0) begin
              fail($sformatf(
                   "N %0d req %b ptr %0d: valid %b onehot %b with no request",
                   N,
                   req,
                   pointer,
                   valid,
                   onehot
                   ));
            end
          end else if (!valid || 32'(index) != expected || onehot != (N'(1) << expected)) begin
            fail($sformatf(
                 "N %0d req %b ptr %0d: valid %b index %0d onehot %b, expected %0d",
                 N,
                 req,
                 pointer,
                 valid,
                 index,
                 onehot,
                 expected
                 ));
          end
        end
      end
      finished++;
    end
  end

  initial begin
    $display("seed none, every request pattern and pointer is applied");
    wait (finished == SIZE_COUNT);
    $display("%0d picks, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
