// Hand-off contract of the input-buffer queues: the cells they own from link to dequeue.
module rsf_input_buffer_queues_contract
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned N       = 4,
    parameter  int unsigned CELLS   = 256,
    parameter  int unsigned QUEUES  = IM_QUEUES,
    localparam int unsigned ROWS    = CELLS / N,
    localparam int unsigned ROW_AW  = $clog2(ROWS),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1),
    localparam int unsigned CELLS_W = CELL_ADDR_W + 2
) (
    input logic                                                    clk_i,
    input logic                                                    rst_ni,
    input logic             [WRITES_PER_CYCLE-1:0]                 enq_valid_i,
    input rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]                 enq_entry_i,
    input logic             [          QUEUES-1:0][     DEQ_W-1:0] deq_count_i,
    input logic             [          QUEUES-1:0][     DEQ_W-1:0] deq_markers_i,
    input rsf_queue_entry_t [          QUEUES-1:0][PAGE_CELLS-1:0] front_i,
    input logic             [          QUEUES-1:0][   FRONT_W-1:0] front_count_i,
    input logic             [               N-1:0]                 free_busy_i,
    input logic             [               N-1:0]                 free_valid_i,
    input logic             [               N-1:0][    ROW_AW-1:0] free_row_i,
    input logic             [         CELLS_W-1:0]                 cells_i,
    input logic                                                    parity_error_i
);

  function automatic logic [CELLS-1:0] cell_bit(logic [CELL_ADDR_W-1:0] addr);
    return (32'(addr) < CELLS) ? CELLS'(1) << addr : '0;
  endfunction

  // ---------------------------------------------------------------- FRONT
  // Cells in view at the front, those dequeued now, and the markers among them
  logic [CELLS-1:0] front_cells;
  int unsigned front_entries;
  logic [CELLS-1:0] dequeued;
  logic [QUEUES-1:0][DEQ_W-1:0] markers_taken;
  logic [CELLS-1:0] appended;
  logic [CELLS-1:0] packet_freed;
  logic entry_flipped;
  logic front_flipped;

  always_comb begin
    front_cells   = '0;
    front_entries = 0;
    dequeued      = '0;
    markers_taken = '0;
    front_flipped = 1'b0;
    for (int q = 0; q < QUEUES; q++) begin
      for (int i = 0; i < PAGE_CELLS; i++) begin
        if (32'(front_count_i[q]) > i && !front_i[q][i].marker) begin
          front_cells |= cell_bit(front_i[q][i].addr);
          front_entries++;
        end
        if (32'(front_count_i[q]) > i && !entry_ok(front_i[q][i])) front_flipped = 1'b1;
        if (32'(deq_count_i[q]) > i) begin
          if (front_i[q][i].marker) markers_taken[q]++;
          else dequeued |= cell_bit(front_i[q][i].addr);
        end
      end
    end
    appended = '0;
    entry_flipped = 1'b0;
    for (int s = 0; s < WRITES_PER_CYCLE; s++) begin
      if (enq_valid_i[s]) begin
        appended |= cell_bit(enq_entry_i[s].addr);
        if (!entry_ok(enq_entry_i[s])) entry_flipped = 1'b1;
      end
    end
    packet_freed = '0;
    for (int g = 0; g < N; g++) begin
      if (free_valid_i[g]) packet_freed[g*ROWS+32'(free_row_i[g])] = 1'b1;
    end
  end

  // ---------------------------------------------------------------- OWNERSHIP
  logic [CELLS-1:0] owned_q;
  logic kept_q;  // a front was left in place after the last dequeue
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front_q;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count_q;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count_q;
  logic tainted_q;  // an entry was linked or seen at the front with its parity flipped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q       <= '0;
      kept_q        <= 1'b0;
      front_q       <= '0;
      front_count_q <= '0;
      deq_count_q   <= '0;
      tainted_q     <= 1'b0;
    end else begin
      owned_q       <= (owned_q & ~dequeued & ~packet_freed) | appended;
      kept_q        <= 1'b1;
      front_q       <= front_i;
      front_count_q <= front_count_i;
      deq_count_q   <= deq_count_i;
      if (entry_flipped || front_flipped) tainted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- TAKES
  for (genvar s = 0; s < WRITES_PER_CYCLE; s++) begin : g_slot
    a_takes_new_cell :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !enq_valid_i[s] || 32'(enq_entry_i[s].addr) < CELLS && !enq_entry_i[s].marker
        && !owned_q[enq_entry_i[s].addr]);

    for (genvar t = s + 1; t < WRITES_PER_CYCLE; t++) begin : g_other
      a_takes_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(enq_valid_i[s] && enq_valid_i[t]) || enq_entry_i[s].addr != enq_entry_i[t].addr);
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    a_takes_dequeue_front :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        deq_count_i[q] <= DEQ_W'(PAGE_CELLS) && 32'(deq_count_i[q]) <= 32'(front_count_i[q])
        && deq_markers_i[q] == markers_taken[q]);

    // ---------------------------------------------------------------- GIVES
    // What stays after a dequeue keeps its place at the front. The testbench flips bits of a
    // front in place to test the freeze, so a front with a bad entry is left out.
    for (genvar i = 0; i < PAGE_CELLS; i++) begin : g_entry
      a_gives_front_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni || front_flipped)
          !kept_q || 32'(deq_count_q[q]) + i >= PAGE_CELLS
          || 32'(deq_count_q[q]) + i >= 32'(front_count_q[q])
          || front_i[q][i] == front_q[q][(32'(deq_count_q[q])+i)%PAGE_CELLS]);
    end

    a_gives_front_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || front_flipped)
        !kept_q || 32'(front_count_i[q]) + 32'(deq_count_q[q]) >= 32'(front_count_q[q]));
  end

  a_gives_front_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (front_cells & ~owned_q) == '0 && $countones(
      front_cells
  ) == front_entries);

  a_gives_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(cells_i) == $countones(owned_q));

  for (genvar g = 0; g < N; g++) begin : g_group
    a_gives_packet_free :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !free_valid_i[g] || !free_busy_i[g] && owned_q[g*ROWS+32'(free_row_i[g])]
        && !dequeued[g*ROWS+32'(free_row_i[g])]);
  end

  a_gives_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || tainted_q) !parity_error_i);

endmodule

bind rsf_input_buffer_queues rsf_input_buffer_queues_contract #(
    .N     (N),
    .CELLS (CFG.ib_cells),
    .QUEUES(QUEUES)
) u_queues_contract (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .enq_valid_i   (enq_valid_i),
    .enq_entry_i   (enq_entry_i),
    .deq_count_i   (deq_count_i),
    .deq_markers_i (deq_markers_i),
    .front_i       (front_o),
    .front_count_i (front_count_o),
    .free_busy_i   (free_busy_i),
    .free_valid_i  (free_valid_o),
    .free_row_i    (free_row_o),
    .cells_i       (cells_o),
    .parity_error_i(parity_error_o)
);
