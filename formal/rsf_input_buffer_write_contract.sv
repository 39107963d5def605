// Hand-off contract of input-buffer write placement: rows leave the free lists with a write start.
module rsf_input_buffer_write_contract
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned N      = 4,
    parameter  int unsigned CELLS  = 256,
    localparam int unsigned ROWS   = CELLS / N,
    localparam int unsigned ROW_AW = $clog2(ROWS),
    localparam int unsigned FREE_W = $clog2(ROWS + 1)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic             [               N-1:0]             free_push_i,
    input logic             [               N-1:0][ROW_AW-1:0] free_row_i,
    input logic             [               N-1:0]             start_valid_i,
    input logic             [               N-1:0][ROW_AW-1:0] start_row_i,
    input logic             [               N-1:0][FREE_W-1:0] free_rows_i,
    input logic             [WRITES_PER_CYCLE-1:0]             enq_valid_i,
    input rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]             enq_entry_i,
    input logic                                                parity_error_i
);

  // ---------------------------------------------------------------- OWNERSHIP
  logic [N-1:0][ROWS-1:0] held_q;  // off the free list

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int g = 0; g < N; g++) begin
        if (free_push_i[g]) held_q[g][free_row_i[g]] <= 1'b0;
        if (start_valid_i[g]) held_q[g][start_row_i[g]] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- TAKES
  for (genvar g = 0; g < N; g++) begin : g_group
    a_takes_push_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !free_push_i[g] || held_q[g][free_row_i[g]]);

    // ---------------------------------------------------------------- GIVES
    a_gives_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_rows_i[g]) + $countones(
        held_q[g]
    ) == ROWS);

    a_gives_start_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !start_valid_i[g] || !held_q[g][start_row_i[g]]);

    logic [WRITES_PER_CYCLE-1:0] linked;

    for (genvar s = 0; s < WRITES_PER_CYCLE; s++) begin : g_slot
      assign linked[s] = enq_valid_i[s] && 32'(enq_entry_i[s].addr) / ROWS == g;
    end

    a_gives_one_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        linked
    ) == 32'(start_valid_i[g]));
  end

  // Every linked entry is a cell, sealed, and names the row its group started.
  for (genvar s = 0; s < WRITES_PER_CYCLE; s++) begin : g_slot
    logic [CELL_ADDR_W-1:0] addr;
    int unsigned group;

    assign addr  = enq_entry_i[s].addr;
    assign group = 32'(addr) / ROWS;

    a_gives_link_started :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !enq_valid_i[s] || 32'(addr) < CELLS && start_valid_i[group%N]
        && start_row_i[group%N] == addr[ROW_AW-1:0] && !enq_entry_i[s].marker
        && entry_ok(
        enq_entry_i[s]
    ));
  end

  a_gives_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_error_i);

endmodule

bind rsf_input_buffer_write rsf_input_buffer_write_contract #(
    .N    (N),
    .CELLS(CFG.ib_cells)
) u_write_contract (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .free_push_i   (free_push_i),
    .free_row_i    (free_row_i),
    .start_valid_i (start_valid_o),
    .start_row_i   (start_row_o),
    .free_rows_i   (free_rows_o),
    .enq_valid_i   (enq_valid_o),
    .enq_entry_i   (enq_entry_o),
    .parity_error_i(parity_error_o)
);
