// One input queue: head and prefetched page in registers, tail page in registers, full pages in the page RAM.
module rsf_input_buffer_queue
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PAGE_W      = 9,
    parameter  int unsigned FIRST_SPARE = 0,
    localparam int unsigned FRONT_W     = $clog2(FRONT_CELLS + 1),
    localparam int unsigned TAIL_W      = $clog2(TAIL_CELLS + 1),
    localparam int unsigned ENQ_W       = $clog2(WRITES_PER_CYCLE + 1),
    localparam int unsigned DEQ_W       = $clog2(PAGE_CELLS + 1),
    localparam int unsigned PTR_W       = PAGE_W + 1,
    localparam int unsigned CELLS_W     = CELL_ADDR_W + 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    // enqueue
    input  logic             [           ENQ_W-1:0] enq_count_i,
    input  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry_i,
    // dequeue from the front
    input  logic             [           DEQ_W-1:0] deq_count_i,
    output rsf_queue_entry_t [      PAGE_CELLS-1:0] front_o,
    output logic             [         FRONT_W-1:0] front_count_o,
    // full tail page to the page RAM
    output logic                                    flush_req_o,
    output logic                                    flush_urgent_o,
    input  logic                                    flush_grant_i,
    output logic             [           PTR_W-1:0] flush_page_o,
    output rsf_queue_entry_t [      PAGE_CELLS-1:0] flush_entries_o,
    input  logic             [           PTR_W-1:0] new_spare_i,
    // page RAM to the front
    output logic                                    refill_req_o,
    input  logic                                    refill_grant_i,
    output logic             [           PTR_W-1:0] refill_page_o,
    input  logic                                    refill_valid_i,
    input  rsf_queue_entry_t [      PAGE_CELLS-1:0] refill_entries_i,
    input  logic             [           PTR_W-1:0] refill_next_i,
    // status
    output logic                                    tail_open_o,
    output logic                                    tail_open_next_o,
    output logic             [         CELLS_W-1:0] cells_o,
    output logic                                    parity_error_o
);

  localparam int unsigned MID_W = CELLS_W;
  localparam logic [FRONT_W-1:0] FRONT_FULL = FRONT_W'(FRONT_CELLS);
  localparam logic [FRONT_W-1:0] REFILL_ROOM = FRONT_W'(FRONT_CELLS - PAGE_CELLS);
  localparam logic [TAIL_W-1:0] PAGE_COUNT = TAIL_W'(PAGE_CELLS);
  localparam logic [TAIL_W-1:0] URGENT_COUNT = TAIL_W'(2 * PAGE_CELLS);
  // The open flag is a cycle old when placement reads it and a placed cell links a cycle later,
  // so it keeps room for two decision cycles of entries.
  localparam int unsigned OPEN_COUNT = TAIL_CELLS - 2 * WRITES_PER_CYCLE;

  function automatic logic [PTR_W-1:0] seal_page(logic [PAGE_W-1:0] page);
    return {^page, page};
  endfunction

  function automatic logic page_ok(logic [PTR_W-1:0] pointer);
    return ^pointer == 1'b0;
  endfunction

  // STATE
  rsf_queue_entry_t front_q[FRONT_CELLS];
  rsf_queue_entry_t tail_q[TAIL_CELLS];
  logic [FRONT_W-1:0] front_count_q;
  logic [TAIL_W-1:0] tail_count_q;
  logic [MID_W-1:0] mid_pages_q;
  logic [PTR_W-1:0] mid_head_q;
  logic [PTR_W-1:0] spare_q;
  logic refill_inflight_q;
  logic tail_open_q;
  logic tail_open_next;

  // MOVES
  logic [FRONT_W-1:0] front_room;
  logic [TAIL_W-1:0] bypass_count;
  logic [TAIL_W-1:0] tail_removed;
  logic [FRONT_W-1:0] append_count;
  logic [FRONT_W-1:0] front_kept;
  logic [TAIL_W-1:0] tail_kept;

  // Moves are decided on the front left after this cycle's dequeue, which the plan registers
  // a cycle ahead, so a refill is not held back by the late dequeue.
  assign front_room = FRONT_FULL - front_kept;

  always_comb begin
    bypass_count = '0;
    if (enable_i && mid_pages_q == '0 && !refill_inflight_q) begin
      bypass_count = (TAIL_W'(front_room) < tail_count_q) ? TAIL_W'(front_room) : tail_count_q;
    end
  end

  assign flush_req_o = enable_i && tail_count_q >= PAGE_COUNT
                    && (mid_pages_q != '0 || front_kept == FRONT_FULL);
  assign flush_urgent_o = flush_req_o && tail_count_q >= URGENT_COUNT;
  assign refill_req_o = enable_i && mid_pages_q != '0 && front_kept <= REFILL_ROOM
                     && !refill_inflight_q;

  assign tail_removed = flush_grant_i ? PAGE_COUNT : bypass_count;
  assign append_count = refill_valid_i ? FRONT_W'(PAGE_CELLS) : FRONT_W'(bypass_count);
  assign front_kept = front_count_q - FRONT_W'(deq_count_i);
  assign tail_kept = tail_count_q - tail_removed;

  // FRONT UPDATE
  rsf_queue_entry_t append_entry[FRONT_CELLS];
  rsf_queue_entry_t front_next  [FRONT_CELLS];

  always_comb begin
    for (int unsigned index = 0; index < FRONT_CELLS; index++) begin
      if (refill_valid_i) begin
        append_entry[index] = (index < PAGE_CELLS) ? refill_entries_i[index%PAGE_CELLS] : '0;
      end else begin
        append_entry[index] = tail_q[index];
      end
    end
    for (int unsigned index = 0; index < FRONT_CELLS; index++) begin
      if (FRONT_W'(index) < front_kept) begin
        front_next[index] = front_q[(index+32'(deq_count_i))%FRONT_CELLS];
      end else begin
        front_next[index] = append_entry[(index-32'(front_kept))%FRONT_CELLS];
      end
    end
  end

  // TAIL UPDATE
  // A kept entry moves down by tail_removed and never from beyond the tail, so the source
  // index needs no wrap. The compare only keeps the unselected sums inside the array.
  rsf_queue_entry_t tail_next[TAIL_CELLS];

  always_comb begin
    logic [TAIL_W:0] source;
    for (int unsigned index = 0; index < TAIL_CELLS; index++) begin
      source = (TAIL_W + 1)'(index) + (TAIL_W + 1)'(tail_removed);
      if (TAIL_W'(index) < tail_kept && 32'(source) < TAIL_CELLS) begin
        tail_next[index] = tail_q[TAIL_W'(source)];
      end else if (32'(index) < 32'(tail_kept) + 32'(enq_count_i)) begin
        tail_next[index] = enq_entry_i[(index-32'(tail_kept))%WRITES_PER_CYCLE];
      end else begin
        tail_next[index] = '0;
      end
    end
  end

  // ENTRY STORAGE
  // Entries are data only. Stale slots beyond the counts are never read.
  always_ff @(posedge clk_i) begin
    for (int unsigned index = 0; index < FRONT_CELLS; index++) begin
      front_q[index] <= front_next[index];
    end
    for (int unsigned index = 0; index < TAIL_CELLS; index++) begin
      tail_q[index] <= tail_next[index];
    end
  end

  // CONTROL
  assign tail_open_next = 32'(tail_count_q) + 32'(enq_count_i) <= OPEN_COUNT;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      front_count_q     <= '0;
      tail_count_q      <= '0;
      mid_pages_q       <= '0;
      mid_head_q        <= seal_page(PAGE_W'(FIRST_SPARE));
      spare_q           <= seal_page(PAGE_W'(FIRST_SPARE));
      refill_inflight_q <= 1'b0;
      tail_open_q       <= 1'b1;
    end else begin
      front_count_q <= front_kept + append_count;
      tail_count_q  <= tail_kept + TAIL_W'(enq_count_i);
      tail_open_q   <= tail_open_next;
      mid_pages_q   <= mid_pages_q + MID_W'(flush_grant_i) - MID_W'(refill_grant_i);
      if (flush_grant_i) begin
        spare_q <= new_spare_i;
      end
      if (refill_valid_i) begin
        mid_head_q <= refill_next_i;
      end
      if (refill_grant_i) begin
        refill_inflight_q <= 1'b1;
      end else if (refill_valid_i) begin
        refill_inflight_q <= 1'b0;
      end
    end
  end

  // OUTPUTS
  for (genvar index = 0; index < PAGE_CELLS; index++) begin : g_views
    assign front_o[index] = front_q[index];
    assign flush_entries_o[index] = tail_q[index];
  end

  assign front_count_o = front_count_q;
  assign tail_open_o = tail_open_q;
  assign tail_open_next_o = tail_open_next;
  assign flush_page_o = spare_q;
  assign refill_page_o = mid_head_q;
  assign cells_o = CELLS_W'(front_count_q) + CELLS_W'(tail_count_q)
                 + {mid_pages_q[MID_W-4:0] + (MID_W - 3)'(refill_inflight_q), 3'b000};

  // Pointers are checked where they are used.
  assign parity_error_o = (flush_grant_i && !page_ok(
      spare_q
  )) || (refill_grant_i && !page_ok(
      mid_head_q
  )) || (refill_valid_i && !page_ok(
      refill_next_i
  ));

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_front_bound :
  assert property (front_count_q <= FRONT_FULL);
  a_tail_bound :
  assert property (32'(tail_kept) + 32'(enq_count_i) <= TAIL_CELLS);
  a_deq_bound :
  assert property (FRONT_W'(deq_count_i) <= front_count_q);
  a_refill_room :
  assert property (refill_valid_i |-> 32'(front_kept) + PAGE_CELLS <= FRONT_CELLS);
  a_refill_order :
  assert property (refill_valid_i |-> refill_inflight_q);
  a_moves_exclusive :
  assert property (!(flush_grant_i && bypass_count != '0));
  a_flush_requested :
  assert property (flush_grant_i |-> flush_req_o);
  a_refill_requested :
  assert property (refill_grant_i |-> refill_req_o);
  a_empty_chain :
  assert property (mid_pages_q == '0 && !refill_inflight_q && page_ok(
      mid_head_q
  ) && page_ok(
      spare_q
  ) |-> mid_head_q == spare_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
