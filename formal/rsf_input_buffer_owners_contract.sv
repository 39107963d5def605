// Single ownership and conservation of input-buffer rows, stated over the hand-off contracts.
module rsf_input_buffer_owners_contract
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned N       = 4,
    parameter  int unsigned CELLS   = 256,
    localparam int unsigned ROWS    = CELLS / N,
    localparam int unsigned FREE_W  = $clog2(ROWS + 1),
    localparam int unsigned CELLS_W = CELL_ADDR_W + 2,
    localparam int unsigned READS_W = $clog2(N * BANKS_PER_GROUP + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic [      N-1:0][FREE_W-1:0] free_rows_i,
    input logic [CELLS_W-1:0]             queue_cells_i,
    input logic [READS_W-1:0]             reads_pending_i
);

  // ---------------------------------------------------------------- OWNERS
  // Free lists, queues with the open-packet store, and reads planned
  logic [N-1:0][ROWS-1:0] held;
  logic [CELLS-1:0] queued;
  logic [CELLS-1:0] pending;

  assign held    = u_write.u_write_contract.held_q;
  assign queued  = u_queues.u_queues_contract.owned_q;
  assign pending = u_plan.u_plan_contract.pending_q;

  // ---------------------------------------------------------------- ONE OWNER PER ROW
  // A row off the free list is either queued or pending, never both.
  logic [CELLS-1:0] row_ok;

  always_comb begin
    for (int c = 0; c < CELLS; c++) begin
      row_ok[c] = held[c/ROWS][c%ROWS] ? queued[c] != pending[c] : !queued[c] && !pending[c];
    end
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok == '1);

  a_pending_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(reads_pending_i) == $countones(
      pending
  ));

  // ---------------------------------------------------------------- CONSERVATION
  int unsigned free_total;

  always_comb begin
    free_total = 0;
    for (int g = 0; g < N; g++) free_total += 32'(free_rows_i[g]);
  end

  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      free_total + 32'(queue_cells_i) + 32'(reads_pending_i) == CELLS);

endmodule

bind rsf_input_buffer rsf_input_buffer_owners_contract #(
    .N    (N),
    .CELLS(CELLS)
) u_owners_contract (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .free_rows_i    (free_rows),
    .queue_cells_i  (queue_cells),
    .reads_pending_i(reads_pending_q)
);
