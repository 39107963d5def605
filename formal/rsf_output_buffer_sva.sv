// Output buffer row and copy accounting for the formal proof and the output buffer testbench.
module rsf_output_buffer_sva #(
    parameter  int unsigned G            = 4,
    parameter  int unsigned N            = 4,
    parameter  int unsigned CAPACITY     = 32,
    parameter  int unsigned START_W      = 16,
    parameter  int unsigned PORT_LSB     = 3,
    localparam int unsigned ROWS         = CAPACITY / G,
    localparam int unsigned ROW_ADDR_W   = $clog2(ROWS),
    localparam int unsigned PORT_IW      = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned FREE_W       = $clog2(ROWS + 1),
    localparam int unsigned CELL_COUNT_W = $clog2(CAPACITY) + 1,
    localparam int unsigned CLASSES      = 2
) (
    input logic                                        clk_i,
    input logic                                        rst_ni,
    input logic                                        frozen_i,
    input logic [G-1:0][FREE_W-1:0]                    row_count_i,
    input logic [N-1:0][CLASSES-1:0][CELL_COUNT_W-1:0] queue_count_i,
    input logic [N-1:0][CLASSES-1:0][G-1:0]            append_i,
    input logic [G-1:0]                                write_start_i,
    input logic [G-1:0][ROW_ADDR_W-1:0]                write_row_i,
    input logic [G-1:0][N-1:0]                         write_ports_i,
    input logic [N-1:0]                                planned_i,
    input logic [G-1:0]                                read_start_i,
    input logic [G-1:0][ROW_ADDR_W-1:0]                read_row_i,
    input logic [G-1:0][START_W-1:0]                   start_i,
    input logic [G-1:0]                                row_free_i
);

  // The start record type is local to the buffer, so its port field is taken at PORT_LSB.
  logic [G-1:0][PORT_IW-1:0] read_port;

  for (genvar g = 0; g < G; g++) begin : g_start
    assign read_port[g] = start_i[g][PORT_LSB+:PORT_IW];
  end

  // ---------------------------------------------------------------- COPIES PER ROW AND PORT
  // A bit is set when a write joins the row to a port queue and cleared when that port's read
  // of the row starts. A row is in use while any of its bits is set.
  logic [G-1:0][ROWS-1:0][N-1:0] copy_q;
  logic [CELL_COUNT_W-1:0] pending_q;  // reads planned and not yet started

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q    <= '0;
      pending_q <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        for (int p = 0; p < N; p++) begin
          if (read_start_i[g] && 32'(read_port[g]) == p) copy_q[g][read_row_i[g]][p] <= 1'b0;
          if (append_i[p][0][g] || append_i[p][1][g]) copy_q[g][write_row_i[g]][p] <= 1'b1;
        end
      end
      pending_q <= pending_q + CELL_COUNT_W'($countones(planned_i))
          - CELL_COUNT_W'($countones(read_start_i));
    end
  end

  // ---------------------------------------------------------------- SUMS
  int unsigned free_rows;
  int unsigned queued;
  int unsigned copies;
  int unsigned rows_in_use;
  int unsigned extra_copies;

  always_comb begin
    free_rows = 0;
    for (int g = 0; g < G; g++) free_rows += 32'(row_count_i[g]);
    queued = 0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < CLASSES; c++) queued += 32'(queue_count_i[p][c]);
    end
    copies       = 0;
    rows_in_use  = 0;
    extra_copies = 0;
    for (int g = 0; g < G; g++) begin
      for (int r = 0; r < ROWS; r++) begin
        int unsigned held;
        held = 32'($countones(copy_q[g][r]));
        copies += held;
        if (held != 0) begin
          rows_in_use += 1;
          extra_copies += held - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- CONSERVATION
  // The checks stop at a freeze, because a pointer that fails parity is dequeued without a read.
  a_rows_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      free_rows + queued + 32'(pending_q) - extra_copies == CAPACITY);

  a_rows_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      free_rows + rows_in_use == CAPACITY);

  a_copies_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      queued + 32'(pending_q) == copies);

  // ---------------------------------------------------------------- PER GROUP
  for (genvar g = 0; g < G; g++) begin : g_group
    logic [N-1:0] joined;
    logic [N-1:0] read_row_copies;

    always_comb begin
      for (int p = 0; p < N; p++) joined[p] = append_i[p][0][g] || append_i[p][1][g];
    end

    assign read_row_copies = copy_q[g][read_row_i[g]];

    // A row is written only when free, and joins one queue per port of its tag.
    a_write_free_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        !write_start_i[g] || copy_q[g][write_row_i[g]] == '0);

    a_write_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        write_start_i[g] ? joined == write_ports_i[g] && joined != '0 : joined == '0);

    // Each copy is read once, by its own port.
    a_read_own_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        !read_start_i[g] || read_row_copies[read_port[g]]);

    // The row is freed by the read of its last copy and by no other.
    a_free_on_last_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        row_free_i[g] == (read_start_i[g] && $countones(read_row_copies) == 1));
  end

endmodule

bind rsf_output_buffer rsf_output_buffer_sva #(
    .G       (G),
    .N       (N),
    .CAPACITY(CAPACITY),
    .START_W ($bits(start_t)),
    .PORT_LSB(TX_W + 1)
) u_output_buffer_sva (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .frozen_i     (frozen_q),
    .row_count_i  (row_count),
    .queue_count_i(queue_count),
    .append_i     (append),
    .write_start_i(write_start),
    .write_row_i  (row_head),
    .write_ports_i(write_ports),
    .planned_i    (planned),
    .read_start_i (read_start),
    .read_row_i   (freed_row),
    .start_i      (start),
    .row_free_i   (row_free)
);
