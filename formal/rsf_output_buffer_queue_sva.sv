// Page structure of one output queue for the formal proof and the output buffer testbench.
module rsf_output_buffer_queue_sva
  import rsf_pkg::*;
#(
    parameter  int unsigned APPENDS      = 4,
    parameter  int unsigned ADDR_W       = 5,
    parameter  int unsigned PAGES        = 8,
    localparam int unsigned ENTRY_W      = ADDR_W + 1,
    localparam int unsigned PAGE_ID_W    = $clog2(PAGES),
    localparam int unsigned SLOT_W       = $clog2(PAGE_CELLS),
    localparam int unsigned FILL_W       = SLOT_W + 1,
    localparam int unsigned POSITION_W   = FILL_W + 1,
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1,
    localparam int unsigned PAGE_W       = PAGE_CELLS * ENTRY_W,
    localparam int unsigned WORD_W       = PAGE_W + PAGE_ID_W + 1,
    localparam int unsigned RANK_W       = PAGE_ID_W + 1
) (
    input logic                                    clk_i,
    input logic                                    rst_ni,
    input logic [     APPENDS-1:0]                 append_i,
    input logic [     APPENDS-1:0]                 append_flip_i,
    input logic [     APPENDS-1:0][POSITION_W-1:0] append_position_i,
    input logic                                    complete_i,
    input logic [   PAGE_ID_W-1:0]                 free_head_i,
    input logic [      PAGE_W-1:0]                 tail_i,
    input logic [      FILL_W-1:0]                 tail_fill_i,
    input logic [   PAGE_ID_W-1:0]                 tail_id_i,
    input logic [   PAGE_ID_W-1:0]                 tail_next_i,
    input logic [      PAGE_W-1:0]                 head_i,
    input logic                                    head_valid_i,
    input logic                                    head_loaded_i,
    input logic [      SLOT_W-1:0]                 head_slot_i,
    input logic [   PAGE_ID_W-1:0]                 head_id_i,
    input logic [   PAGE_ID_W-1:0]                 head_next_i,
    input logic [      PAGE_W-1:0]                 next_i,
    input logic                                    next_valid_i,
    input logic [   PAGE_ID_W-1:0]                 next_next_i,
    input logic                                    read_pending_i,
    input logic [   PAGE_ID_W-1:0]                 read_id_i,
    input logic [CELL_COUNT_W-1:0]                 count_i
);

  // ---------------------------------------------------------------- PAGE RANKS
  // Each page in use gets a rank when it is allocated, one above the page it follows, so the
  // pages from the head to the allocated successor of the tail carry consecutive ranks.
  localparam int unsigned RANKS = 2 ** RANK_W;
  localparam logic [PAGES-1:0][RANK_W-1:0] RANK_RESET = (PAGES * RANK_W)'(1) << RANK_W;
  localparam logic [RANKS-1:0][PAGE_ID_W-1:0] PAGE_RESET = (RANKS * PAGE_ID_W)'(1) << PAGE_ID_W;

  logic [PAGES-1:0][RANK_W-1:0] rank_q;
  logic [RANKS-1:0][PAGE_ID_W-1:0] page_at_q;  // page of each rank, which keeps ranks apart
  logic [RANK_W-1:0] tail_rank_q;
  logic tainted_q;  // an entry was stored with its parity flipped

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rank_q      <= RANK_RESET;
      page_at_q   <= PAGE_RESET;
      tail_rank_q <= '0;
      tainted_q   <= 1'b0;
    end else begin
      if (complete_i) begin
        tail_rank_q <= tail_rank_q + 1'b1;
        rank_q[free_head_i] <= tail_rank_q + RANK_W'(2);
        page_at_q[tail_rank_q+RANK_W'(2)] <= free_head_i;
      end
      if ((append_i & append_flip_i) != '0) tainted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- PAGES IN USE
  logic [PAGES-1:0] held;
  logic [WORD_W-1:0] word[PAGES];
  logic [PAGE_ID_W-1:0] head_page;
  logic [RANK_W-1:0] head_rank;
  logic [RANK_W-1:0] span;  // tail rank less head rank
  logic [PAGES-1:0] on_chain;
  logic [PAGE_ID_W:0] held_count;

  assign held = u_free_pages.u_free_list_sva.held_q;
  assign head_page = head_valid_i ? head_id_i : tail_id_i;
  assign head_rank = rank_q[head_page];
  assign span = tail_rank_q - head_rank;

  for (genvar x = 0; x < PAGES; x++) begin : g_word
    assign word[x] = u_pages.g_flops.memory_q[x];
    assign on_chain[x] = held[x] && PAGE_ID_W'(x) != tail_next_i;
  end

  always_comb begin
    held_count = '0;
    for (int x = 0; x < PAGES; x++) held_count += (PAGE_ID_W + 1)'(held[x]);
  end

  function automatic logic [PAGE_W-1:0] page_of(logic [WORD_W-1:0] w);
    return w[PAGE_W-1:0];
  endfunction

  function automatic logic [PAGE_ID_W-1:0] next_of(logic [WORD_W-1:0] w);
    return w[PAGE_W+:PAGE_ID_W];
  endfunction

  // ---------------------------------------------------------------- APPENDED ENTRIES
  logic [APPENDS-1:0][PAGE_ID_W-1:0] append_page;
  logic [APPENDS-1:0][SLOT_W-1:0] append_slot;

  always_comb begin
    for (int a = 0; a < APPENDS; a++) begin
      append_page[a] = (32'(append_position_i[a]) < PAGE_CELLS) ? tail_id_i : tail_next_i;
      append_slot[a] = append_position_i[a][SLOT_W-1:0];
    end
  end

  // ---------------------------------------------------------------- STRUCTURE
  a_page_numbers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(tail_id_i) < PAGES && 32'(tail_next_i) < PAGES && tail_id_i != tail_next_i
      && held[tail_id_i] && held[tail_next_i] && 32'(tail_fill_i) < PAGE_CELLS
      && (!head_valid_i || 32'(head_id_i) < PAGES && on_chain[head_id_i]
      && head_id_i != tail_id_i));

  a_tail_ranks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rank_q[tail_id_i] == tail_rank_q && rank_q[tail_next_i] == tail_rank_q + 1'b1);

  a_held_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(held_count) == 32'(span) + 2 && 32'(span) + 2 <= PAGES);

  // Entries from the head slot to the tail fill, page by page.
  a_fill :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_valid_i ? span != '0 && PAGE_CELLS * 32'(span) + 32'(tail_fill_i)
      == 32'(head_slot_i) + 32'(count_i) : 32'(head_slot_i) + 32'(count_i) == 32'(tail_fill_i));

  for (genvar x = 0; x < PAGES; x++) begin : g_page
    logic [PAGE_ID_W-1:0] next;

    assign next = next_of(word[x]);

    a_rank_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held[x] || RANK_W'(rank_q[x] - head_rank) <= span + 1'b1);

    a_rank_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !held[x] || 32'(page_at_q[rank_q[x]]) == x);

    // Every page before the tail is written and links to the page one rank above it.
    a_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !on_chain[x] || PAGE_ID_W'(x) == tail_id_i
        || !(^word[x][WORD_W-1:PAGE_W]) && 32'(next) < PAGES && held[next]
        && rank_q[next] == rank_q[x] + 1'b1);
  end

  // The head and prefetched pages are copies of their RAM words, as is a read in flight.
  a_head_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(head_valid_i && head_loaded_i)
      || head_i == page_of(
      word[head_id_i]
  ) && head_next_i == next_of(
      word[head_id_i]
  ));

  a_next_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !next_valid_i || head_valid_i && head_loaded_i && head_next_i != tail_id_i
      && next_i == page_of(
      word[head_next_i]
  ) && next_next_i == next_of(
      word[head_next_i]
  ));

  a_read_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !read_pending_i || 32'(read_id_i) < PAGES && on_chain[read_id_i] && read_id_i != tail_id_i
      && u_pages.g_flops.rdata_q == word[read_id_i]);

  // ---------------------------------------------------------------- LIVE ENTRIES
  // An entry is live from its append to its dequeue. The tail page lives in tail_i, every other
  // page in the RAM word of its number. The checks per entry are generated only for the small
  // queues of the formal proofs.
  localparam int unsigned INDUCTION_PAGES = 16;

  if (PAGES <= INDUCTION_PAGES) begin : g_induction
    logic [PAGES-1:0][PAGE_CELLS-1:0] live;
    logic [PAGES-1:0][PAGE_CELLS-1:0][ENTRY_W-1:0] entry;

    always_comb begin
      for (int x = 0; x < PAGES; x++) begin
        for (int s = 0; s < PAGE_CELLS; s++) begin
          live[x][s] = on_chain[x] && (PAGE_ID_W'(x) != head_page || s >= 32'(head_slot_i))
              && (PAGE_ID_W'(x) != tail_id_i || s < 32'(tail_fill_i));
          entry[x][s] = (PAGE_ID_W'(x) == tail_id_i) ? tail_i[s*ENTRY_W+:ENTRY_W] :
              word[x][s*ENTRY_W+:ENTRY_W];
        end
      end
    end

    for (genvar x = 0; x < PAGES; x++) begin : g_live
      for (genvar s = 0; s < PAGE_CELLS; s++) begin : g_entry
        a_live_parity :
        assert property (@(posedge clk_i) disable iff (!rst_ni || tainted_q)
            !live[x][s] || !(^entry[x][s]));
      end
    end
  end

endmodule

bind rsf_output_buffer_queue rsf_output_buffer_queue_sva #(
    .APPENDS(APPENDS),
    .ADDR_W (ADDR_W),
    .PAGES  (PAGES)
) u_queue_sva (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .append_i         (append_i),
    .append_flip_i    (append_flip_i),
    .append_position_i(append_position),
    .complete_i       (complete),
    .free_head_i      (free_head),
    .tail_i           (tail_q),
    .tail_fill_i      (tail_fill_q),
    .tail_id_i        (tail_id_q),
    .tail_next_i      (tail_next_q),
    .head_i           (head_q),
    .head_valid_i     (head_valid_q),
    .head_loaded_i    (head_loaded_q),
    .head_slot_i      (head_slot_q),
    .head_id_i        (head_id_q),
    .head_next_i      (head_next_q),
    .next_i           (next_q),
    .next_valid_i     (next_valid_q),
    .next_next_i      (next_next_q),
    .read_pending_i   (read_pending_q),
    .read_id_i        (read_id_q),
    .count_i          (count_q)
);
