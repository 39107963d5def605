// One output queue as a linked list of pages of cell addresses, with its own page RAM.
module rsf_output_buffer_queue
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter int unsigned APPENDS = CFG.ports_per_module,  // appends per cycle, one per group
    localparam int unsigned ADDR_W = $clog2(CFG.ob_cells),
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic [     APPENDS-1:0]             append_i,
    input  logic [     APPENDS-1:0][ADDR_W-1:0] append_addr_i,
    input  logic [     APPENDS-1:0]             append_flip_i,     // store with the parity flipped
    input  logic                                dequeue_i,
    output logic                                head_ready_o,
    output logic [      ADDR_W-1:0]             head_addr_o,
    output logic                                head_parity_ok_o,
    output logic [CELL_COUNT_W-1:0]             count_o,
    output logic                                parity_error_o
);

  // Kept as its own model class so the simulator builds it once for all instances.
  /* verilator no_inline_module */

  localparam int unsigned PAGES = CFG.ob_cells / PAGE_CELLS + 4;
  localparam int unsigned PAGE_ID_W = $clog2(PAGES);
  localparam int unsigned ENTRY_W = ADDR_W + 1;  // address and its parity
  localparam int unsigned ENTRY_SLOT_W = $clog2(PAGE_CELLS);
  localparam int unsigned FILL_W = ENTRY_SLOT_W + 1;
  localparam int unsigned WORD_W = PAGE_CELLS * ENTRY_W + PAGE_ID_W + 1;
  localparam int unsigned APPEND_W = $clog2(APPENDS + 1);

  typedef logic [ENTRY_W-1:0] entry_t;
  typedef entry_t [PAGE_CELLS-1:0] page_t;

  // ---------------------------------------------------------------- STATE
  page_t tail_q;
  logic [FILL_W-1:0] tail_fill_q;  // 0 to 7, a full page leaves at once
  logic [PAGE_ID_W-1:0] tail_id_q;
  logic [PAGE_ID_W-1:0] tail_next_q;  // allocated ahead for the link word

  page_t head_q;
  logic head_valid_q;  // head page is in head_q, else the head reads the tail page
  logic head_loaded_q;  // head_q holds the page named by head_id_q
  logic [ENTRY_SLOT_W-1:0] head_slot_q;
  logic [PAGE_ID_W-1:0] head_id_q;
  logic [PAGE_ID_W-1:0] head_next_q;

  page_t next_q;
  logic next_valid_q;
  logic [PAGE_ID_W-1:0] next_next_q;

  logic read_pending_q;
  logic [PAGE_ID_W-1:0] read_id_q;
  logic [CELL_COUNT_W-1:0] count_q;

  // ---------------------------------------------------------------- APPEND
  // Each append lands at the tail fill plus the number of appends below it. The positions are
  // counted side by side and every entry is picked with an AND-OR, because a chain of eight
  // position increments sat on the path from the link select to the head page.
  localparam int unsigned MERGED = 2 * PAGE_CELLS;
  localparam int unsigned POSITION_W = FILL_W + 1;

  entry_t merged[MERGED];
  logic [APPEND_W-1:0] appended;
  logic complete;
  page_t completed_page;
  page_t overflow_page;
  logic [APPENDS-1:0][POSITION_W-1:0] append_position;
  entry_t append_entry[APPENDS];

  always_comb begin
    for (int a = 0; a < APPENDS; a++) begin
      logic [APPENDS-1:0] below;
      below = (APPENDS'(1) << a) - APPENDS'(1);
      append_position[a] = POSITION_W'(tail_fill_q) + POSITION_W'($countones(append_i & below));
      append_entry[a] = {^append_addr_i[a] ^ append_flip_i[a], append_addr_i[a]};
    end
    for (int e = 0; e < MERGED; e++) begin
      logic taken;
      taken = 1'b0;
      merged[e] = '0;
      for (int a = 0; a < APPENDS; a++) begin
        if (append_i[a] && 32'(append_position[a]) == e) begin
          taken = 1'b1;
          merged[e] |= append_entry[a];
        end
      end
      if (!taken && e < PAGE_CELLS) merged[e] = tail_q[e%PAGE_CELLS];
    end
    appended = APPEND_W'($countones(append_i));
    complete = 32'(tail_fill_q) + 32'(appended) >= PAGE_CELLS;
    for (int e = 0; e < PAGE_CELLS; e++) begin
      completed_page[e] = merged[e];
      overflow_page[e]  = merged[PAGE_CELLS+e];
    end
  end

  // ---------------------------------------------------------------- PAGE MEMORY
  logic free_available;
  logic [PAGE_ID_W-1:0] free_head;
  logic free_push;
  logic [PAGE_ID_W-1:0] free_push_id;
  logic free_parity_error;
  logic [$clog2(PAGES+1)-1:0] unused_free_count;
  logic issue_read;
  logic [PAGE_ID_W-1:0] issue_id;
  logic [WORD_W-1:0] read_word;
  page_t read_page;
  logic [PAGE_ID_W-1:0] read_next;
  logic read_next_parity_ok;

  // A page number past the end can only come from a corrupted pointer, which parity reports, or
  // from state before reset, so it is turned into page 0 to keep the access legal.
  logic [PAGE_ID_W-1:0] write_address;
  logic [PAGE_ID_W-1:0] read_address;

  assign write_address = (32'(tail_id_q) < PAGES) ? tail_id_q : '0;
  assign read_address  = (32'(issue_id) < PAGES) ? issue_id : '0;

  rsf_ram_1r1w #(
      .WIDTH(WORD_W),
      .DEPTH(PAGES)
  ) u_pages (
      .clk_i  (clk_i),
      .we_i   (complete),
      .waddr_i(write_address),
      .wdata_i({^tail_next_q, tail_next_q, completed_page}),
      .re_i   (issue_read),
      .raddr_i(read_address),
      .rdata_o(read_word)
  );

  assign read_page = read_word[PAGE_CELLS*ENTRY_W-1:0];
  assign read_next = read_word[PAGE_CELLS*ENTRY_W+:PAGE_ID_W];
  assign read_next_parity_ok = !(^read_word[WORD_W-1:PAGE_CELLS*ENTRY_W]);

  // Pages 0 and 1 start as the tail page and its successor.
  rsf_output_buffer_free_list #(
      .ITEMS(PAGES),
      .FIRST(2)
  ) u_free_pages (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (free_push),
      .push_item_i   (free_push_id),
      .pop_i         (complete),
      .available_o   (free_available),
      .head_o        (free_head),
      .count_o       (unused_free_count),
      .parity_error_o(free_parity_error)
  );

  // ---------------------------------------------------------------- HEAD
  entry_t head_entry;

  assign head_entry = head_valid_q ? head_q[head_slot_q] : tail_q[head_slot_q];
  assign head_ready_o = count_q != '0 && (!head_valid_q || head_loaded_q);
  assign head_addr_o = head_entry[ADDR_W-1:0];
  assign head_parity_ok_o = !(^head_entry);
  assign count_o = count_q;

  // Prefetch the page after the head, or the head page itself while it is not loaded. A page
  // other than the tail has been written in an earlier cycle.
  always_comb begin
    issue_read = 1'b0;
    issue_id   = head_next_q;
    if (head_valid_q && !read_pending_q) begin
      if (!head_loaded_q) begin
        issue_read = 1'b1;
        issue_id   = head_id_q;
      end else if (!next_valid_q && head_next_q != tail_id_q) begin
        issue_read = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q         <= '0;
      tail_fill_q    <= '0;
      tail_id_q      <= '0;
      tail_next_q    <= PAGE_ID_W'(1);
      head_q         <= '0;
      head_valid_q   <= 1'b0;
      head_loaded_q  <= 1'b0;
      head_slot_q    <= '0;
      head_id_q      <= '0;
      head_next_q    <= '0;
      next_q         <= '0;
      next_valid_q   <= 1'b0;
      next_next_q    <= '0;
      read_pending_q <= 1'b0;
      read_id_q      <= '0;
      count_q        <= '0;
    end else begin
      logic [FILL_W:0] slot_after;
      page_t head_page;
      logic head_valid;
      logic head_loaded;
      logic [PAGE_ID_W-1:0] head_id;
      logic [PAGE_ID_W-1:0] head_next;
      logic next_valid;

      // Tail
      if (complete) begin
        tail_q      <= overflow_page;
        tail_fill_q <= FILL_W'(32'(tail_fill_q) + 32'(appended) - PAGE_CELLS);
        tail_id_q   <= tail_next_q;
        tail_next_q <= free_head;
      end else begin
        tail_q      <= completed_page;
        tail_fill_q <= tail_fill_q + FILL_W'(appended);
      end

      // Head, first as the appends leave it
      head_page   = head_q;
      head_valid  = head_valid_q;
      head_loaded = head_loaded_q;
      head_id     = head_id_q;
      head_next   = head_next_q;
      next_valid  = next_valid_q;
      if (!head_valid_q && complete) begin
        head_page   = completed_page;
        head_valid  = 1'b1;
        head_loaded = 1'b1;
        head_id     = tail_id_q;
        head_next   = tail_next_q;
      end

      // then as the dequeue leaves it
      slot_after = {1'b0, head_slot_q} + (FILL_W + 1)'(dequeue_i);
      if (32'(slot_after) == PAGE_CELLS) begin
        slot_after = '0;
        if (next_valid) begin
          head_page   = next_q;
          head_id     = head_next;
          head_next   = next_next_q;
          head_loaded = 1'b1;
          next_valid  = 1'b0;
        end else if (head_next == tail_id_q && complete) begin
          head_page   = completed_page;
          head_id     = tail_id_q;
          head_next   = tail_next_q;
          head_loaded = 1'b1;
        end else if (head_next == tail_id_q || head_next == tail_next_q && complete) begin
          head_valid = 1'b0;
        end else begin
          head_id     = head_next;
          head_loaded = 1'b0;
        end
      end

      // A page read lands where the head state now expects it.
      if (read_pending_q) begin
        if (head_valid && !head_loaded && head_id == read_id_q) begin
          head_page   = read_page;
          head_next   = read_next;
          head_loaded = 1'b1;
        end else if (head_valid && head_loaded && !next_valid && head_next == read_id_q) begin
          next_q      <= read_page;
          next_next_q <= read_next;
          next_valid = 1'b1;
        end
      end

      head_q         <= head_page;
      head_valid_q   <= head_valid;
      head_loaded_q  <= head_loaded;
      head_slot_q    <= slot_after[ENTRY_SLOT_W-1:0];
      head_id_q      <= head_id;
      head_next_q    <= head_next;
      next_valid_q   <= next_valid;
      read_pending_q <= issue_read;
      read_id_q      <= issue_id;
      count_q        <= count_q + CELL_COUNT_W'(appended) - CELL_COUNT_W'(dequeue_i);
    end
  end

  // A head page is returned when its last entry is dequeued.
  always_comb begin
    free_push    = 1'b0;
    free_push_id = head_valid_q ? head_id_q : tail_id_q;
    if (dequeue_i && 32'(head_slot_q) == PAGE_CELLS - 1) begin
      free_push = 1'b1;
    end
  end

  assign parity_error_o = free_parity_error || (read_pending_q && !read_next_parity_ok);

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_dequeue_ready :
  assert property (dequeue_i |-> head_ready_o);
  a_page_for_tail :
  assert property (complete |-> free_available);
  a_count_bound :
  assert property (32'(count_q) <= CFG.ob_cells);
  a_tail_fill :
  assert property (32'(tail_fill_q) < PAGE_CELLS);
  a_tail_holds_head :
  assert property (!head_valid_q |-> 32'(head_slot_q) + 32'(count_q) == 32'(tail_fill_q));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
