// Buffer conservation of the output buffer, stated over the ownership of its hand-off contracts.
module rsf_output_buffer_conservation_sva
  import rsf_pkg::*;
#(
    parameter  bit          PACKET       = 1'b0,
    parameter  int unsigned N            = 4,
    parameter  int unsigned CAPACITY     = 32,
    localparam int unsigned G            = N,
    localparam int unsigned ROWS         = CAPACITY / G,
    localparam int unsigned FREE_W       = $clog2(ROWS + 1),
    localparam int unsigned CELL_COUNT_W = $clog2(CAPACITY) + 1,
    localparam int unsigned REF_W        = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     frozen_i,
    input logic [G-1:0][      FREE_W-1:0]                           row_count_i,
    input logic [N-1:0][ NUM_CLASSES-1:0][CELL_COUNT_W-1:0]         queue_count_i,
    input logic [CELL_COUNT_W-1:0]                                  reads_pending_i,
    input logic [CELL_COUNT_W+2:0]                                  given_i,
    input logic [G-1:0]                                             write_start_i,
    input logic [G-1:0][       REF_W-1:0]                           write_copies_i,
    input logic [G-1:0]                                             read_start_i,
    input logic [G-1:0][$clog2(ROWS)-1:0]                           read_row_i
);

  localparam int unsigned SUM_W = $clog2(CAPACITY * (N + 1) + 1) + 2;

  typedef logic [SUM_W-1:0] sum_t;

  // ---------------------------------------------------------------- OWNERS
  // Free list, port queues, descriptors and reads in flight, as each contract keeps them
  logic [G-1:0][ROWS-1:0] held;
  logic [G-1:0][ROWS-1:0][REF_W-1:0] left;
  logic [N-1:0][NUM_CLASSES-1:0][CAPACITY-1:0] queued;
  logic [CAPACITY-1:0][N-1:0] pending;
  logic [CAPACITY-1:0][N-1:0] given;

  for (genvar g = 0; g < G; g++) begin : g_group
    assign held[g] = g_free_rows[g].u_free_rows.u_free_contract.held_q;
    assign left[g] = g_refs[g].u_refs.u_refs_contract.left_q;
  end

  for (genvar p = 0; p < N; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign queued[p][c] = g_port_queues[p].g_class[c].u_queue.u_queue_contract.owned_q;
    end
  end

  if (PACKET) begin : g_packet
    assign pending = g_packet_plan.u_desc_plan.u_plan_contract.pending_q;
    assign given   = g_packet_desc.u_desc.u_desc_contract.given_q;
  end else begin : g_cell
    assign pending = g_cell_plan.u_read_plan.u_plan_contract.pending_q;
    assign given   = '0;
  end

  // ---------------------------------------------------------------- ONE OWNER PER ROW AND COPY
  // A row off the free list has as many copies left as it has owners, and every copy has one.
  logic [CAPACITY-1:0] row_ok;
  sum_t extra;

  always_comb begin
    extra = '0;
    for (int g = 0; g < G; g++) begin
      for (int r = 0; r < ROWS; r++) begin
        int unsigned addr;
        int unsigned copies;
        logic single;
        addr   = g * ROWS + r;
        copies = 0;
        single = 1'b1;
        for (int p = 0; p < N; p++) begin
          int unsigned owners;
          owners = 32'(queued[p][0][addr]) + 32'(queued[p][1][addr]) + 32'(pending[addr][p])
              + 32'(given[addr][p]);
          copies += owners;
          if (owners > 1) single = 1'b0;
        end
        row_ok[addr] = single && (held[g][r] ? left[g][r] != '0 && copies == 32'(left[g][r]) :
            left[g][r] == '0 && copies == 0);
        if (left[g][r] != '0) extra += sum_t'(left[g][r]) - sum_t'(1);
      end
    end
  end

  a_one_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i) row_ok == '1);

  // ---------------------------------------------------------------- COPIES BEYOND THE FIRST
  // Counted from the starts as well, because the solver does not relate a sum over rows in
  // one cycle to the same sum in the next.
  sum_t extra_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      extra_q <= '0;
    end else begin
      sum_t next;
      next = extra_q;
      for (int g = 0; g < G; g++) begin
        if (write_start_i[g]) next += sum_t'(write_copies_i[g]) - sum_t'(1);
        if (read_start_i[g] && left[g][read_row_i[g]] > REF_W'(1)) next -= sum_t'(1);
      end
      extra_q <= next;
    end
  end

  a_extra_copies :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i) extra_q == extra);

  // ---------------------------------------------------------------- CONSERVATION
  // Free rows, queued copies, copies with descriptors and reads in flight, less the copies
  // beyond the first of each row, equal the capacity. The copies with descriptors are counted
  // from a register, so the other owners are summed a cycle earlier to match.
  sum_t free_rows;
  sum_t queued_copies;
  sum_t others_q;
  logic counted_q;

  always_comb begin
    free_rows = '0;
    for (int g = 0; g < G; g++) free_rows += sum_t'(row_count_i[g]);
    queued_copies = '0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) queued_copies += sum_t'(queue_count_i[p][c]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      others_q  <= '0;
      counted_q <= 1'b0;
    end else begin
      others_q  <= free_rows + queued_copies + sum_t'(reads_pending_i) - extra_q;
      counted_q <= !frozen_i;
    end
  end

  a_conservation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !counted_q || sum_t'(others_q + sum_t'(given_i)) == sum_t'(CAPACITY));

endmodule

bind rsf_output_buffer rsf_output_buffer_conservation_sva #(
    .PACKET  (PACKET),
    .N       (N),
    .CAPACITY(CAPACITY)
) u_conservation_sva (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .frozen_i       (frozen_q),
    .row_count_i    (row_count),
    .queue_count_i  (queue_count),
    .reads_pending_i(reads_pending_q),
    .given_i        (held_copies),
    .write_start_i  (write_start),
    .write_copies_i (write_copies),
    .read_start_i   (read_start),
    .read_row_i     (freed_row)
);
