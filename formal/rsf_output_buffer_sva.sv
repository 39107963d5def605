// Output buffer row accounting shared by the formal proofs and the output buffer testbench.
module rsf_output_buffer_sva #(
    parameter  int unsigned G            = 4,
    parameter  int unsigned N            = 4,
    parameter  int unsigned CAPACITY     = 32,
    localparam int unsigned ROWS         = CAPACITY / G,
    localparam int unsigned FREE_W       = $clog2(ROWS + 1),
    localparam int unsigned CELL_COUNT_W = $clog2(CAPACITY) + 1,
    localparam int unsigned CLASSES      = 2
) (
    input logic                                           clk_i,
    input logic                                           rst_ni,
    input logic [G-1:0][FREE_W-1:0]                       row_count_i,
    input logic [N-1:0][CLASSES-1:0][CELL_COUNT_W-1:0]    queue_count_i,
    input logic [CELL_COUNT_W-1:0]                        reads_pending_i,
    input logic [N-1:0][CLASSES-1:0][G-1:0]               append_i,
    input logic [G-1:0]                                   write_start_i,
    input logic [N-1:0][CLASSES-1:0]                      dequeue_i,
    input logic [G-1:0]                                   read_start_i
);

  int unsigned free_rows;
  int unsigned queued;
  int unsigned appended;
  int unsigned dequeued;

  always_comb begin
    free_rows = 0;
    for (int g = 0; g < G; g++) free_rows += 32'(row_count_i[g]);
    queued   = 0;
    appended = 0;
    dequeued = 0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < CLASSES; c++) begin
        queued += 32'(queue_count_i[p][c]);
        dequeued += 32'(dequeue_i[p][c]);
        for (int g = 0; g < G; g++) appended += 32'(append_i[p][c][g]);
      end
    end
  end

  // Free rows, queued cells and reads planned but not started add up to the capacity.
  a_rows_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_rows + queued + 32'(reads_pending_i) == CAPACITY);

  // Every started write joins exactly one queue, and every group gives it one row.
  for (genvar g = 0; g < G; g++) begin : g_group
    int unsigned joins;

    always_comb begin
      joins = 0;
      for (int p = 0; p < N; p++) begin
        for (int c = 0; c < CLASSES; c++) joins += 32'(append_i[p][c][g]);
      end
    end

    a_write_joins_one_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) joins == 32'(write_start_i[g]));

    a_free_rows_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(row_count_i[g]) <= ROWS);
  end

  // A read starts only where one was planned.
  a_read_planned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'($countones(read_start_i)) <= 32'(reads_pending_i));

  a_queued_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queued <= CAPACITY);

endmodule

bind rsf_output_buffer rsf_output_buffer_sva #(
    .G       (G),
    .N       (N),
    .CAPACITY(CAPACITY)
) u_output_buffer_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .row_count_i    (row_count),
    .queue_count_i  (queue_count),
    .reads_pending_i(reads_pending_q),
    .append_i       (append),
    .write_start_i  (write_start),
    .dequeue_i      (dequeue),
    .read_start_i   (read_start)
);
