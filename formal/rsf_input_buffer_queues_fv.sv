// Proof harness for the input-buffer queues alone, driven by free links and free dequeues.
module rsf_input_buffer_queues_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 4 * NUM_CLASSES + NUM_CLASSES,
    localparam int unsigned ROW_AW  = $clog2(CELLS / PORTS),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     enable_i,
    input logic             [WRITES_PER_CYCLE-1:0]                  enq_valid_i,
    input logic             [WRITES_PER_CYCLE-1:0][      QUEUE_W-1:0] enq_queue_i,
    input rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]                  enq_entry_i,
    input rsf_seg_info_t    [WRITES_PER_CYCLE-1:0]                  enq_seg_i,
    input logic             [           PORTS-1:0]                  free_busy_i,
    input logic             [          QUEUES-1:0][        DEQ_W-1:0] deq_count_i,
    input logic             [          QUEUES-1:0][        DEQ_W-1:0] deq_markers_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };
  localparam int unsigned K = CFG.modules;
  localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1);
  localparam int unsigned TAIL_W = $clog2(TAIL_CELLS + 1);
  localparam int unsigned ENQ_W = $clog2(WRITES_PER_CYCLE + 1);
  localparam int unsigned COUNT_W = CELL_ADDR_W + 2;
  localparam int unsigned OPEN_MCAST = PACKET ? PORTS * pkt_max_cells(CFG) : 0;
  localparam int unsigned PAGES = CELLS / PAGE_CELLS + 2 * QUEUES
      + mcast_limit(CFG) * K / PAGE_CELLS + (OPEN_MCAST * K + PAGE_CELLS - 1) / PAGE_CELLS;
  localparam int unsigned PAGE_W = $clog2(PAGES);
  localparam int unsigned PTR_W = PAGE_W + 1;
  localparam int unsigned PAGE_ROW_W = PAGE_CELLS * ENTRY_W + PTR_W;
  localparam int unsigned PAGE_SEQ_W = PAGE_W + 1;
  localparam int unsigned PAGE_COUNT_W = $clog2(PAGES + 1);

  // ---------------------------------------------------------------- RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // ---------------------------------------------------------------- PHASE
  logic [1:0] phase;
  logic [SLOT_W-1:0] unused_slot;

  rsf_slot_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_o(phase),
      .slot_o (unused_slot)
  );

  // ---------------------------------------------------------------- UNIT
  logic [PORTS-1:0] free_valid;
  logic [PORTS-1:0][ROW_AW-1:0] free_row;
  logic [PORTS-1:0][LPORT_W-1:0] free_port;
  logic [ENQ_W-1:0] discards;
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count;
  rsf_queue_counts_t enq_counts;
  logic [NUM_CLASSES-1:0] mc_head_valid;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms;
  logic [IM_QUEUES-1:0] tail_open;
  logic [IM_QUEUES-1:0] tail_open_next;
  logic [PORTS-1:0] hold_room;
  logic [COUNT_W-1:0] cells;
  logic [NUM_CLASSES-1:0][ENQ_W-1:0] mc_enq;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] mc_closed;
  logic parity_error;

  rsf_input_buffer_queues #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase),
      .enable_i        (enable_i),
      .enq_valid_i     (enq_valid_i),
      .enq_queue_i     (enq_queue_i),
      .enq_entry_i     (enq_entry_i),
      .enq_seg_i       (enq_seg_i),
      .free_busy_i     (free_busy_i),
      .free_valid_o    (free_valid),
      .free_row_o      (free_row),
      .free_port_o     (free_port),
      .discards_o      (discards),
      .deq_count_i     (deq_count_i),
      .deq_markers_i   (deq_markers_i),
      .front_o         (front),
      .front_count_o   (front_count),
      .enq_counts_o    (enq_counts),
      .mc_head_valid_o (mc_head_valid),
      .mc_head_oms_o   (mc_head_oms),
      .tail_open_o     (tail_open),
      .tail_open_next_o(tail_open_next),
      .hold_room_o     (hold_room),
      .cells_o         (cells),
      .mc_enq_o        (mc_enq),
      .mc_closed_o     (mc_closed),
      .parity_error_o  (parity_error)
  );

  // ---------------------------------------------------------------- PLACEMENT
  // Write placement decides a cycle before the link, on the tail flags and packet room of that
  // cycle, and stops deciding once the buffer freezes. None of this is in the write contract,
  // so the harness states it here as the real placement keeps it.
  logic enable_q;
  logic [IM_QUEUES-1:0] tail_open_q;
  logic [PORTS-1:0] hold_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b1;
      tail_open_q <= '1;
      hold_room_q <= '1;
    end else begin
      enable_q    <= enable_i;
      tail_open_q <= tail_open;
      hold_room_q <= hold_room;
    end
  end

  function automatic logic number_used(int unsigned queue);
    return queue < 2 * K || (queue >= 2 * MAX_MODULES && queue < IM_QUEUES);
  endfunction

  always_comb begin
    assume (enable_q || !enable_i);
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (enq_valid_i[slot]) begin
        assume (enable_q && number_used(32'(enq_queue_i[slot])) && tail_open_q[enq_queue_i[slot]]);
        assume (entry_ok(enq_entry_i[slot]) && 32'(enq_entry_i[slot].lport) < PORTS);
        assume (hold_room_q[enq_entry_i[slot].lport]);
        if (32'(enq_queue_i[slot]) >= 2 * MAX_MODULES) begin
          assume ((enq_entry_i[slot].oms >> K) == '0);
          assume (marker_tails_open(tail_open_q, enq_entry_i[slot].oms, enq_queue_i[slot][0]));
        end else begin
          assume (enq_entry_i[slot].oms == '0);
        end
        for (int unsigned other = slot + 1; other < WRITES_PER_CYCLE; other++) begin
          assume (!enq_valid_i[other] || enq_entry_i[other].lport != enq_entry_i[slot].lport);
        end
      end
    end
  end

  // ---------------------------------------------------------------- STRUCTURE
  // Every entry in a front, a tail, a live page or an open packet is tied to the cells the
  // contract owns, so that the induction can start from any state that keeps these.
  function automatic logic [CELLS-1:0] cell_bit(rsf_queue_entry_t entry);
    return (32'(entry.addr) < CELLS) ? CELLS'(1) << entry.addr : '0;
  endfunction

  function automatic logic ptr_ok(logic [PTR_W-1:0] pointer);
    return ^pointer == 1'b0 && 32'(pointer[PAGE_W-1:0]) < PAGES;
  endfunction

  logic [CELLS-1:0] owned;
  assign owned = u_dut.u_queues_contract.owned_q;

  // PAGE OWNERS
  // A flush gives its page the next sequence number of its queue, so the live pages of a queue
  // are those at most its page count behind, and each points to the next.
  logic [PAGES-1:0] page_live_q;
  logic [PAGES-1:0][QUEUE_W-1:0] page_owner_q;
  logic [PAGES-1:0][PAGE_SEQ_W-1:0] page_seq_q;
  logic [QUEUES-1:0][PAGE_SEQ_W-1:0] flush_seq_q;
  logic [PAGE_W-1:0] flush_target;
  logic [PAGE_W-1:0] freed_target;

  assign flush_target = u_dut.flush_page[u_dut.flush_index][PAGE_W-1:0];
  assign freed_target = u_dut.freed_page_q[PAGE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_live_q  <= '0;
      page_owner_q <= '0;
      page_seq_q   <= '0;
      flush_seq_q  <= '0;
    end else begin
      if (u_dut.freed_valid_q) page_live_q[freed_target] <= 1'b0;
      if (|u_dut.flush_grant) begin
        page_live_q[flush_target]  <= 1'b1;
        page_owner_q[flush_target] <= QUEUE_W'(u_dut.flush_index);
        page_seq_q[flush_target]   <= flush_seq_q[u_dut.flush_index];
        flush_seq_q[u_dut.flush_index] <= flush_seq_q[u_dut.flush_index] + 1'b1;
      end
    end
  end

  // QUEUE VIEWS
  rsf_queue_entry_t [QUEUES-1:0][FRONT_CELLS-1:0] front_entry;
  logic [QUEUES-1:0][COUNT_W-1:0] mid_pages;
  logic [QUEUES-1:0] inflight;
  logic [QUEUES-1:0][PTR_W-1:0] mid_head;
  logic [QUEUES-1:0][PTR_W-1:0] spare;
  logic [QUEUES-1:0][CELLS-1:0] queue_cells;
  logic [QUEUES-1:0][COUNT_W-1:0] queue_cell_count;
  logic [QUEUES-1:0][COUNT_W-1:0] queue_marker_count;
  logic [QUEUES-1:0] queue_good;
  logic [QUEUES-1:0] chain_good;

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_view
    rsf_queue_entry_t tail[TAIL_CELLS];
    logic [FRONT_W-1:0] count;
    logic [TAIL_W-1:0] tail_count;
    logic tail_flag;
    logic [ENQ_W-1:0] enq_count;

    for (genvar i = 0; i < FRONT_CELLS; i++) begin : g_front
      assign front_entry[q][i] = u_dut.g_queue[q].u_queue.front_q[i];
    end
    for (genvar i = 0; i < TAIL_CELLS; i++) begin : g_tail
      assign tail[i] = u_dut.g_queue[q].u_queue.tail_q[i];
    end
    assign count = u_dut.g_queue[q].u_queue.front_count_q;
    assign tail_count = u_dut.g_queue[q].u_queue.tail_count_q;
    assign tail_flag = u_dut.g_queue[q].u_queue.tail_open_q;
    assign mid_pages[q] = u_dut.g_queue[q].u_queue.mid_pages_q;
    assign inflight[q] = u_dut.g_queue[q].u_queue.refill_inflight_q;
    assign mid_head[q] = u_dut.g_queue[q].u_queue.mid_head_q;
    assign spare[q] = u_dut.g_queue[q].u_queue.spare_q;
    assign enq_count = u_dut.enq_count[q];

    always_comb begin
      logic entries_good;
      entries_good = 1'b1;
      queue_cells[q] = '0;
      queue_cell_count[q] = '0;
      queue_marker_count[q] = '0;
      for (int unsigned i = 0; i < FRONT_CELLS; i++) begin
        if (FRONT_W'(i) < count) begin
          entries_good &= entry_ok(front_entry[q][i]);
          if (front_entry[q][i].marker) begin
            entries_good &= q < 2 * K;
            queue_marker_count[q] += 1'b1;
          end else begin
            entries_good &= 32'(front_entry[q][i].addr) < CELLS;
            queue_cell_count[q] += 1'b1;
            queue_cells[q] |= cell_bit(front_entry[q][i]);
          end
        end
      end
      for (int unsigned i = 0; i < TAIL_CELLS; i++) begin
        if (TAIL_W'(i) < tail_count) begin
          entries_good &= entry_ok(tail[i]);
          if (tail[i].marker) begin
            entries_good &= q < 2 * K;
            queue_marker_count[q] += 1'b1;
          end else begin
            entries_good &= 32'(tail[i].addr) < CELLS;
            queue_cell_count[q] += 1'b1;
            queue_cells[q] |= cell_bit(tail[i]);
          end
        end
      end
      // An open tail keeps room for two cycles of links and a tail being linked to for one.
      queue_good[q] = entries_good && 32'(count) <= FRONT_CELLS
          && 32'(tail_count) <= TAIL_CELLS && (!tail_flag || 32'(tail_count) <= TAIL_CELLS - 8)
          && (enq_count == '0 || 32'(tail_count) <= TAIL_CELLS - WRITES_PER_CYCLE)
          && (!inflight[q] || 32'(count) <= FRONT_CELLS - PAGE_CELLS)
          && 32'(mid_pages[q]) <= PAGES;
    end
  end

  // PAGE CHAINS
  logic [PAGES-1:0][PAGE_ROW_W-1:0] page_word;
  logic [PAGES-1:0] page_good;
  logic [CELLS-1:0] page_cells;
  logic [COUNT_W-1:0] page_cell_count;
  logic [COUNT_W-1:0] page_marker_count;
  logic [QUEUES-1:0][PAGE_COUNT_W-1:0] owned_pages;

  for (genvar page = 0; page < PAGES; page++) begin : g_page_view
    assign page_word[page] = u_dut.u_page_ram.g_flops.memory_q[page];
  end

  function automatic rsf_queue_entry_t page_entry(logic [PAGE_ROW_W-1:0] word, int unsigned index);
    return rsf_queue_entry_t'(word[index*ENTRY_W+:ENTRY_W]);
  endfunction

  function automatic logic [PTR_W-1:0] page_next(logic [PAGE_ROW_W-1:0] word);
    return word[PAGE_ROW_W-1-:PTR_W];
  endfunction

  always_comb begin
    logic [QUEUE_W-1:0] owner;
    logic [PAGE_SEQ_W-1:0] behind;
    logic [PAGE_W-1:0] next;
    rsf_queue_entry_t entry;
    page_cells = '0;
    page_cell_count = '0;
    page_marker_count = '0;
    owned_pages = '0;
    for (int unsigned page = 0; page < PAGES; page++) begin
      owner = page_owner_q[page];
      behind = flush_seq_q[owner] - page_seq_q[page];
      next = page_next(page_word[page])[PAGE_W-1:0];
      page_good[page] = 1'b1;
      if (page_live_q[page]) begin
        owned_pages[owner] += 1'b1;
        page_good[page] = 32'(owner) < QUEUES && behind != '0
            && 32'(behind) <= 32'(mid_pages[owner]) + 32'(inflight[owner])
            && ptr_ok(page_next(page_word[page]));
        if (32'(behind) > 1) begin
          page_good[page] &= page_live_q[next] && page_owner_q[next] == owner
              && page_seq_q[next] == page_seq_q[page] + 1'b1;
        end else begin
          page_good[page] &= page_next(page_word[page]) == spare[owner];
        end
        for (int unsigned index = 0; index < PAGE_CELLS; index++) begin
          entry = page_entry(page_word[page], index);
          page_good[page] &= entry_ok(entry);
          if (entry.marker) begin
            page_good[page] &= owner < QUEUE_W'(2 * K);
            page_marker_count += 1'b1;
          end else begin
            page_good[page] &= 32'(entry.addr) < CELLS;
            page_cell_count += 1'b1;
            page_cells |= cell_bit(entry);
          end
        end
      end
    end
  end

  always_comb begin
    for (int unsigned q = 0; q < QUEUES; q++) begin
      chain_good[q] = ptr_ok(spare[q]) && ptr_ok(mid_head[q])
          && 32'(owned_pages[q]) == 32'(mid_pages[q]) + 32'(inflight[q])
          && (inflight[q] == (u_dut.refill_return_q && 32'(u_dut.refill_queue_q) == q));
      if (mid_pages[q] != '0 || inflight[q]) begin
        chain_good[q] &= page_live_q[mid_head[q][PAGE_W-1:0]]
            && 32'(page_owner_q[mid_head[q][PAGE_W-1:0]]) == q
            && page_seq_q[mid_head[q][PAGE_W-1:0]]
               == flush_seq_q[q] - PAGE_SEQ_W'(mid_pages[q]) - PAGE_SEQ_W'(inflight[q]);
      end else begin
        chain_good[q] &= mid_head[q] == spare[q];
      end
      if (inflight[q]) chain_good[q] &= u_dut.freed_page_q == mid_head[q];
    end
  end

  // PAGE OWNERSHIP
  // Every page is exactly one of: never handed out, on the free list, a queue's spare or live.
  logic [PAGES-1:0] page_covered;
  logic [31:0] page_total;
  logic page_fifo_good;

  always_comb begin
    logic [PTR_W-1:0] stored;
    page_fifo_good = 32'(u_dut.page_init_q) >= QUEUES && 32'(u_dut.page_init_q) <= PAGES
        && 32'(u_dut.u_page_free.count_q) <= PAGES
        && 32'(u_dut.u_page_free.read_index_q) < PAGES
        && 32'(u_dut.u_page_free.write_index_q)
           == (32'(u_dut.u_page_free.read_index_q) + 32'(u_dut.u_page_free.count_q)) % PAGES
        && u_dut.u_page_free.pop_valid_q == (u_dut.u_page_free.count_q != '0)
        // A FIFO is not ready in the first cycle after reset, when nothing can be freed.
        && (u_dut.u_page_free.push_ready_q == (32'(u_dut.u_page_free.count_q) != PAGES)
            || (u_dut.u_page_free.count_q == '0 && page_live_q == '0))
        && u_dut.freed_valid_q == u_dut.refill_return_q
        && (!u_dut.refill_return_q || u_dut.u_page_ram.g_flops.rdata_q == page_word[freed_target]);
    page_covered = page_live_q;
    page_total = 32'($countones(page_live_q)) + PAGES - 32'(u_dut.page_init_q)
               + 32'(u_dut.u_page_free.count_q) + QUEUES;
    for (int unsigned page = 0; page < PAGES; page++) begin
      if (page >= 32'(u_dut.page_init_q)) page_covered[page] = 1'b1;
    end
    for (int unsigned q = 0; q < QUEUES; q++) begin
      page_covered[spare[q][PAGE_W-1:0]] = 1'b1;
    end
    for (int unsigned slot = 0; slot < PAGES; slot++) begin
      stored = u_dut.u_page_free.storage_q[slot];
      if ((slot + PAGES - 32'(u_dut.u_page_free.read_index_q)) % PAGES
          < 32'(u_dut.u_page_free.count_q)) begin
        page_fifo_good &= ptr_ok(stored);
        page_covered[stored[PAGE_W-1:0]] = 1'b1;
      end
    end
  end

  // OPEN PACKETS
  logic [CELLS-1:0] hold_cells;
  logic [COUNT_W-1:0] hold_count;
  logic hold_good;

  if (PACKET) begin : g_hold_view
    localparam int unsigned HOLD_DEPTH = 2 ** $clog2(pkt_max_cells(CFG) + 4 * PAGE_CELLS);
    localparam int unsigned HOLD_AW = $clog2(HOLD_DEPTH);

    typedef struct packed {
      logic [QUEUE_W-1:0] target;
      rsf_queue_entry_t   entry;
    } held_t;

    always_comb begin
      held_t held_cell;
      logic [PORTS-1:0] arriving;
      hold_cells = '0;
      hold_count = '0;
      hold_good = 1'b1;
      arriving = '0;
      for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
        if (enq_valid_i[slot]) arriving[enq_entry_i[slot].lport] = 1'b1;
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        hold_good &= 32'(u_dut.g_packet.u_hold.held_q[port]) <= HOLD_DEPTH - 32'(arriving[port])
            && u_dut.g_packet.u_hold.open_q[port] <= u_dut.g_packet.u_hold.held_q[port]
            && HOLD_AW'(u_dut.g_packet.u_hold.head_q[port]
                        + HOLD_AW'(u_dut.g_packet.u_hold.held_q[port]))
               == u_dut.g_packet.u_hold.tail_q[port];
        for (int unsigned index = 0; index < HOLD_DEPTH; index++) begin
          held_cell = u_dut.g_packet.u_hold.data_q[port][index];
          if (32'(HOLD_AW'(index - 32'(u_dut.g_packet.u_hold.head_q[port])))
              < 32'(u_dut.g_packet.u_hold.held_q[port])) begin
            hold_good &= entry_ok(held_cell.entry) && !held_cell.entry.marker
                && 32'(held_cell.entry.addr) < CELLS && number_used(32'(held_cell.target))
                && 32'(held_cell.entry.lport) == port;
            hold_count += 1'b1;
            hold_cells |= cell_bit(held_cell.entry);
          end
        end
      end
    end
  end else begin : g_no_hold
    assign hold_cells = '0;
    assign hold_count = '0;
    assign hold_good  = 1'b1;
  end

  // CELLS AND MARKERS
  logic [CELLS-1:0] queued_cells;
  logic [COUNT_W-1:0] queued_count;
  logic [COUNT_W-1:0] marker_count;

  always_comb begin
    queued_cells = page_cells | hold_cells;
    queued_count = page_cell_count + hold_count;
    marker_count = page_marker_count;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      queued_cells |= queue_cells[q];
      queued_count += queue_cell_count[q];
      marker_count += queue_marker_count[q];
    end
  end

  // ---------------------------------------------------------------- PROPERTIES
  a_queues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_good == '1);

  a_page_chains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_good == '1);

  a_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_good == '1);

  a_page_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      page_fifo_good && page_covered == '1 && page_total == PAGES);

  a_markers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.markers_q == marker_count);

  a_open_packets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_good);

  a_cells_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned == queued_cells && 32'(queued_count) == 32'($countones(owned)));

endmodule
