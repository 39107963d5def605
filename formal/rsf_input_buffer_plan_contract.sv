// Hand-off contract of the input-buffer read plan: cells dequeued and not yet freed by a read.
module rsf_input_buffer_plan_contract
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned N       = 4,
    parameter  int unsigned CELLS   = 256,
    parameter  int unsigned QUEUES  = IM_QUEUES,
    localparam int unsigned ROWS    = CELLS / N,
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input logic             [       1:0]                      phase_i,
    input rsf_queue_entry_t [QUEUES-1:0][     PAGE_CELLS-1:0] front_i,
    input logic             [QUEUES-1:0][        FRONT_W-1:0] front_count_i,
    input logic             [QUEUES-1:0][          DEQ_W-1:0] deq_count_i,
    input logic             [QUEUES-1:0][          DEQ_W-1:0] deq_markers_i,
    input rsf_read_start_t  [     N-1:0][BANKS_PER_GROUP-1:0] starts_i,
    input logic                                               parity_error_i
);

  function automatic logic [CELLS-1:0] cell_bit(logic [CELL_ADDR_W-1:0] addr);
    return (32'(addr) < CELLS) ? CELLS'(1) << addr : '0;
  endfunction

  // ---------------------------------------------------------------- WINDOW
  // Decoded a cycle ahead, as the buffer reads its start table.
  logic [BANKS_PER_GROUP-1:0] window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) window_q <= '0;
    else window_q <= BANKS_PER_GROUP'(1) << WINDOW_W'(phase_i + 2'd2);
  end

  // ---------------------------------------------------------------- DEQUEUE AND RELEASE
  logic [CELLS-1:0] dequeued;
  logic [QUEUES-1:0][DEQ_W-1:0] markers_taken;
  logic [N-1:0] release_now;
  logic [N-1:0][CELL_ADDR_W-1:0] release_addr;
  logic [CELLS-1:0] released;
  logic front_flipped;

  always_comb begin
    dequeued = '0;
    markers_taken = '0;
    front_flipped = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int i = 0; i < PAGE_CELLS; i++) begin
        if (32'(deq_count_i[q]) > i) begin
          if (front_i[q][i].marker) markers_taken[q]++;
          else dequeued |= cell_bit(front_i[q][i].addr);
        end
        if (32'(front_count_i[q]) > i && !entry_ok(front_i[q][i])) front_flipped = 1'b1;
      end
    end
    released = '0;
    for (int g = 0; g < N; g++) begin
      rsf_read_start_t start;
      start = '0;
      for (int c = 0; c < BANKS_PER_GROUP; c++) begin
        if (window_q[c]) start = starts_i[g][c];
      end
      release_now[g]  = start.valid && start.release_row;
      release_addr[g] = start.addr;
      if (release_now[g]) released |= cell_bit(start.addr);
    end
  end

  // ---------------------------------------------------------------- OWNERSHIP
  logic [CELLS-1:0] pending_q;
  logic tainted_q;  // a front entry in view had its parity flipped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      tainted_q <= 1'b0;
    end else begin
      pending_q <= (pending_q | dequeued) & ~released;
      if (front_flipped) tainted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- TAKES
  // The queue entries in view are distinct cells and stay at the front until dequeued.
  logic [CELLS-1:0] front_cells;
  int unsigned front_entries;
  logic kept_q;
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front_q;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count_q;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count_q;

  always_comb begin
    front_cells   = '0;
    front_entries = 0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int i = 0; i < PAGE_CELLS; i++) begin
        if (32'(front_count_i[q]) > i && !front_i[q][i].marker) begin
          front_cells |= cell_bit(front_i[q][i].addr);
          front_entries++;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kept_q        <= 1'b0;
      front_q       <= '0;
      front_count_q <= '0;
      deq_count_q   <= '0;
    end else begin
      kept_q        <= 1'b1;
      front_q       <= front_i;
      front_count_q <= front_count_i;
      deq_count_q   <= deq_count_i;
    end
  end

  a_takes_front_cells :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      front_cells
  ) == front_entries && (front_cells & pending_q) == '0);

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    for (genvar i = 0; i < PAGE_CELLS; i++) begin : g_entry
      a_takes_front_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni || front_flipped)
          !kept_q || 32'(deq_count_q[q]) + i >= PAGE_CELLS
          || 32'(deq_count_q[q]) + i >= 32'(front_count_q[q])
          || front_i[q][i] == front_q[q][(32'(deq_count_q[q])+i)%PAGE_CELLS]);
    end

    a_takes_front_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || front_flipped)
        !kept_q || 32'(front_count_i[q]) + 32'(deq_count_q[q]) >= 32'(front_count_q[q]));

    // ---------------------------------------------------------------- GIVES
    a_gives_dequeue_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_count_i[q] <= DEQ_W'(PAGE_CELLS) && 32'(deq_count_i[q]) <= 32'(front_count_i[q])
        && deq_markers_i[q] == markers_taken[q]);
  end

  // A read frees only a cell of its own group that was dequeued, at the latest in this cycle.
  for (genvar g = 0; g < N; g++) begin : g_group
    a_gives_release_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !release_now[g] || 32'(release_addr[g]) < CELLS && 32'(release_addr[g]) / ROWS == g
        && (pending_q[release_addr[g]] || dequeued[release_addr[g]]));
  end

  a_gives_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || tainted_q) !parity_error_i);

endmodule

bind rsf_input_buffer_plan rsf_input_buffer_plan_contract #(
    .N     (N),
    .CELLS (CFG.ib_cells),
    .QUEUES(QUEUES)
) u_plan_contract (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase_i),
    .front_i       (front_i),
    .front_count_i (front_count_i),
    .deq_count_i   (deq_count_o),
    .deq_markers_i (deq_markers_o),
    .starts_i      (starts_o),
    .parity_error_i(parity_error_o)
);
