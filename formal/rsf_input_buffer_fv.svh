  // ---------------------------------------------------------------- CONFIGURATION
  // The including harness names the queues block in RSF_IB_QUEUES, the read plan in RSF_IB_PLAN
  // and, with the plan, the register of the start window in RSF_IB_WINDOW. Each part below is
  // left out when its block is not in the harness.
  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };
  localparam int unsigned K = CFG.modules;
  localparam int unsigned ROWS = CELLS / PORTS;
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

  // ---------------------------------------------------------------- STRUCTURE
  // Queue entries, pages, open packets and planned reads are tied to the state of their blocks,
  // so that a proof can start from any state that satisfies these properties.

  // Queue numbers of the configuration, as the write stage and the packet hold name them
  function automatic logic number_used(int unsigned queue);
    return queue < 2 * K || (queue >= 2 * MAX_MODULES && queue < IM_QUEUES);
  endfunction

  function automatic logic [CELLS-1:0] cell_bit(rsf_queue_entry_t entry);
    return (32'(entry.addr) < CELLS) ? CELLS'(1) << entry.addr : '0;
  endfunction

  function automatic logic ptr_ok(logic [PTR_W-1:0] pointer);
    return ^pointer == 1'b0 && 32'(pointer[PAGE_W-1:0]) < PAGES;
  endfunction

`ifdef RSF_IB_QUEUES
  // PAGE OWNERS
  // A page written by a flush belongs to its queue until the refill that reads it frees it.
  // Each flush of a queue takes the queue's next sequence number, so the live pages of a queue
  // are those numbered at most its page count behind that number, and each points to the next.
  logic [PAGES-1:0] page_live_q;
  logic [PAGES-1:0][QUEUE_W-1:0] page_owner_q;
  logic [PAGES-1:0][PAGE_SEQ_W-1:0] page_seq_q;
  logic [QUEUES-1:0][PAGE_SEQ_W-1:0] flush_seq_q;
  logic [PAGE_W-1:0] flush_target;
  logic [PAGE_W-1:0] freed_target;

  assign flush_target = `RSF_IB_QUEUES.flush_page[`RSF_IB_QUEUES.flush_index][PAGE_W-1:0];
  assign freed_target = `RSF_IB_QUEUES.freed_page_q[PAGE_W-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_live_q  <= '0;
      page_owner_q <= '0;
      page_seq_q   <= '0;
      flush_seq_q  <= '0;
    end else begin
      if (`RSF_IB_QUEUES.freed_valid_q) page_live_q[freed_target] <= 1'b0;
      if (|`RSF_IB_QUEUES.flush_grant) begin
        page_live_q[flush_target]  <= 1'b1;
        page_owner_q[flush_target] <= QUEUE_W'(`RSF_IB_QUEUES.flush_index);
        page_seq_q[flush_target]   <= flush_seq_q[`RSF_IB_QUEUES.flush_index];
        flush_seq_q[`RSF_IB_QUEUES.flush_index] <= flush_seq_q[`RSF_IB_QUEUES.flush_index] + 1'b1;
      end
    end
  end

  // QUEUE VIEWS
  // Entries below the plan's dequeue count have left their queue in the row accounting. Without
  // the plan nothing is counted as dequeued.
  rsf_queue_entry_t [QUEUES-1:0][FRONT_CELLS-1:0] front;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count;
  logic [QUEUES-1:0][COUNT_W-1:0] mid_pages;
  logic [QUEUES-1:0] inflight;
  logic [QUEUES-1:0][PTR_W-1:0] mid_head;
  logic [QUEUES-1:0][PTR_W-1:0] spare;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count;
  logic [QUEUES-1:0][CELLS-1:0] queue_cells;  // rows of cells queued, dequeued ones left out
  logic [QUEUES-1:0][CELLS-1:0] queue_dequeued;
  logic [QUEUES-1:0][COUNT_W-1:0] queue_cell_count;
  logic [QUEUES-1:0][COUNT_W-1:0] queue_marker_count;
  logic [QUEUES-1:0][DEQ_W-1:0] dequeued_cell_count;
  logic [QUEUES-1:0][DEQ_W-1:0] dequeued_marker_count;
  logic [QUEUES-1:0] queue_good;
  logic [QUEUES-1:0] chain_good;

`ifdef RSF_IB_PLAN
  assign deq_count = `RSF_IB_PLAN.u_accept.deq_count_q;
`else
  assign deq_count = '0;
`endif

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue_view
    rsf_queue_entry_t tail[TAIL_CELLS];
    logic [TAIL_W-1:0] tail_count;
    logic tail_flag;
    logic [ENQ_W-1:0] enq_count;

    for (genvar i = 0; i < FRONT_CELLS; i++) begin : g_front
      assign front[q][i] = `RSF_IB_QUEUES.g_queue[q].u_queue.front_q[i];
    end
    for (genvar i = 0; i < TAIL_CELLS; i++) begin : g_tail
      assign tail[i] = `RSF_IB_QUEUES.g_queue[q].u_queue.tail_q[i];
    end
    assign front_count[q] = `RSF_IB_QUEUES.g_queue[q].u_queue.front_count_q;
    assign tail_count = `RSF_IB_QUEUES.g_queue[q].u_queue.tail_count_q;
    assign tail_flag = `RSF_IB_QUEUES.g_queue[q].u_queue.tail_open_q;
    assign mid_pages[q] = `RSF_IB_QUEUES.g_queue[q].u_queue.mid_pages_q;
    assign inflight[q] = `RSF_IB_QUEUES.g_queue[q].u_queue.refill_inflight_q;
    assign mid_head[q] = `RSF_IB_QUEUES.g_queue[q].u_queue.mid_head_q;
    assign spare[q] = `RSF_IB_QUEUES.g_queue[q].u_queue.spare_q;
    assign enq_count = `RSF_IB_QUEUES.enq_count[q];

    always_comb begin
      logic entries_good;
      entries_good = 1'b1;
      queue_cells[q] = '0;
      queue_dequeued[q] = '0;
      queue_cell_count[q] = '0;
      queue_marker_count[q] = '0;
      dequeued_cell_count[q] = '0;
      dequeued_marker_count[q] = '0;
      for (int unsigned i = 0; i < FRONT_CELLS; i++) begin
        if (FRONT_W'(i) < front_count[q]) begin
          entries_good &= entry_ok(front[q][i]);
          if (front[q][i].marker) begin
            entries_good &= q < 2 * K;
            queue_marker_count[q] += 1'b1;
            if (DEQ_W'(i) < deq_count[q] && i < PAGE_CELLS) dequeued_marker_count[q] += 1'b1;
          end else begin
            entries_good &= 32'(front[q][i].addr) < CELLS;
            queue_cell_count[q] += 1'b1;
            if (DEQ_W'(i) < deq_count[q] && i < PAGE_CELLS) begin
              dequeued_cell_count[q] += 1'b1;
              queue_dequeued[q] |= cell_bit(front[q][i]);
            end else begin
              queue_cells[q] |= cell_bit(front[q][i]);
            end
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
      // Placement reads the open flag a cycle old and links a cycle later, so an open tail
      // keeps room for two cycles of links and a tail being linked to room for one.
      queue_good[q] = entries_good && 32'(front_count[q]) <= FRONT_CELLS
          && 32'(tail_count) <= TAIL_CELLS && (!tail_flag || 32'(tail_count) <= TAIL_CELLS - 8)
          && (enq_count == '0 || 32'(tail_count) <= TAIL_CELLS - WRITES_PER_CYCLE)
          && (!inflight[q] || 32'(front_count[q]) <= FRONT_CELLS - PAGE_CELLS)
          && 32'(mid_pages[q]) <= PAGES && 32'(deq_count[q]) <= 32'(front_count[q]);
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
    assign page_word[page] = `RSF_IB_QUEUES.u_page_ram.g_flops.memory_q[page];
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
          && (inflight[q] == (`RSF_IB_QUEUES.refill_return_q
                              && 32'(`RSF_IB_QUEUES.refill_queue_q) == q));
      if (mid_pages[q] != '0 || inflight[q]) begin
        chain_good[q] &= page_live_q[mid_head[q][PAGE_W-1:0]]
            && 32'(page_owner_q[mid_head[q][PAGE_W-1:0]]) == q
            && page_seq_q[mid_head[q][PAGE_W-1:0]]
               == flush_seq_q[q] - PAGE_SEQ_W'(mid_pages[q]) - PAGE_SEQ_W'(inflight[q]);
      end else begin
        chain_good[q] &= mid_head[q] == spare[q];
      end
      if (inflight[q]) chain_good[q] &= `RSF_IB_QUEUES.freed_page_q == mid_head[q];
    end
  end

  // PAGE OWNERSHIP
  // Every page is exactly one of: never handed out, on the free list, a queue's spare or live.
  logic [PAGES-1:0] page_covered;
  logic [31:0] page_total;
  logic page_fifo_good;

  always_comb begin
    logic [PTR_W-1:0] stored;
    page_fifo_good = 32'(`RSF_IB_QUEUES.page_init_q) >= QUEUES
        && 32'(`RSF_IB_QUEUES.page_init_q) <= PAGES
        && 32'(`RSF_IB_QUEUES.u_page_free.count_q) <= PAGES
        && 32'(`RSF_IB_QUEUES.u_page_free.read_index_q) < PAGES
        && 32'(`RSF_IB_QUEUES.u_page_free.write_index_q)
           == (32'(`RSF_IB_QUEUES.u_page_free.read_index_q)
               + 32'(`RSF_IB_QUEUES.u_page_free.count_q)) % PAGES
        && `RSF_IB_QUEUES.u_page_free.pop_valid_q == (`RSF_IB_QUEUES.u_page_free.count_q != '0)
        // A FIFO is not ready in the first cycle after reset, when nothing can be freed.
        && (`RSF_IB_QUEUES.u_page_free.push_ready_q
            == (32'(`RSF_IB_QUEUES.u_page_free.count_q) != PAGES)
            || (`RSF_IB_QUEUES.u_page_free.count_q == '0 && page_live_q == '0))
        && `RSF_IB_QUEUES.freed_valid_q == `RSF_IB_QUEUES.refill_return_q
        && (!`RSF_IB_QUEUES.refill_return_q || 32'(`RSF_IB_QUEUES.refill_queue_q) < QUEUES)
        && (!`RSF_IB_QUEUES.refill_return_q
            || `RSF_IB_QUEUES.u_page_ram.g_flops.rdata_q == page_word[freed_target]);
    page_covered = page_live_q;
    page_total = 32'($countones(page_live_q)) + PAGES - 32'(`RSF_IB_QUEUES.page_init_q)
               + 32'(`RSF_IB_QUEUES.u_page_free.count_q) + QUEUES;
    for (int unsigned page = 0; page < PAGES; page++) begin
      if (page >= 32'(`RSF_IB_QUEUES.page_init_q)) page_covered[page] = 1'b1;
    end
    for (int unsigned q = 0; q < QUEUES; q++) begin
      page_covered[spare[q][PAGE_W-1:0]] = 1'b1;
    end
    for (int unsigned slot = 0; slot < PAGES; slot++) begin
      stored = `RSF_IB_QUEUES.u_page_free.storage_q[slot];
      if ((slot + PAGES - 32'(`RSF_IB_QUEUES.u_page_free.read_index_q)) % PAGES
          < 32'(`RSF_IB_QUEUES.u_page_free.count_q)) begin
        page_fifo_good &= ptr_ok(stored);
        page_covered[stored[PAGE_W-1:0]] = 1'b1;
      end
    end
  end

  // OPEN PACKETS
  // The packet build holds every cell of an open packet in its port's ring until the packet
  // closes and is linked, or breaks and its rows go back to the free list.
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
        if (`RSF_IB_QUEUES.enq_valid_i[slot]) begin
          arriving[`RSF_IB_QUEUES.enq_entry_i[slot].lport] = 1'b1;
        end
      end
      for (int unsigned port = 0; port < PORTS; port++) begin
        hold_good &= 32'(`RSF_IB_QUEUES.g_packet.u_hold.held_q[port])
                     <= HOLD_DEPTH - 32'(arriving[port])
            && `RSF_IB_QUEUES.g_packet.u_hold.open_q[port]
               <= `RSF_IB_QUEUES.g_packet.u_hold.held_q[port]
            && HOLD_AW'(`RSF_IB_QUEUES.g_packet.u_hold.head_q[port]
                        + HOLD_AW'(`RSF_IB_QUEUES.g_packet.u_hold.held_q[port]))
               == `RSF_IB_QUEUES.g_packet.u_hold.tail_q[port];
        for (int unsigned index = 0; index < HOLD_DEPTH; index++) begin
          held_cell = `RSF_IB_QUEUES.g_packet.u_hold.data_q[port][index];
          if (32'(HOLD_AW'(index - 32'(`RSF_IB_QUEUES.g_packet.u_hold.head_q[port])))
              < 32'(`RSF_IB_QUEUES.g_packet.u_hold.held_q[port])) begin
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

  a_queues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_good == '1);

  a_page_chains :
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_good == '1);

  a_pages :
  assert property (@(posedge clk_i) disable iff (!rst_ni) page_good == '1);

  a_page_owners :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      page_fifo_good && page_covered == '1 && page_total == PAGES);

  a_open_packets :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold_good);
`endif

`ifdef RSF_IB_PLAN
  // READS PLANNED
  // The window reads start slot k in phase k - 1, so in phase 3 all four starts of the plan
  // are still to come and in phase p those after slot p are.
  logic [CELLS-1:0] start_cells;
  logic [COUNT_W-1:0] start_count;
  logic starts_good;

  always_comb begin
    rsf_read_start_t start;
    start_cells = '0;
    start_count = '0;
    for (int unsigned group = 0; group < PORTS; group++) begin
      for (int unsigned slot = 0; slot < BANKS_PER_GROUP; slot++) begin
        start = `RSF_IB_PLAN.u_accept.starts_q[group][slot];
        if ((phase == 2'd3 || slot > 32'(phase)) && start.valid && start.release_row) begin
          start_count += 1'b1;
          start_cells |= CELLS'(1) << (group * ROWS + 32'(start.addr[ROW_AW-1:0]));
        end
      end
    end
    starts_good = `RSF_IB_WINDOW == BANKS_PER_GROUP'(1) << WINDOW_W'(phase + 2'd1)
        || (`RSF_IB_WINDOW == '0 && `RSF_IB_PLAN.u_accept.starts_q == '0);
  end

  // PLAN STAGE
  // In phase 2 the items registered in phase 1 still name the fronts they were taken from,
  // because nothing leaves a front before phase 3. Item i of a bulk run is the entry of its
  // class queue after the earlier items of the same class. The pairs registered with the items
  // are those of the items.
  function automatic logic same_entry(rsf_plan_item_t item, rsf_queue_entry_t entry);
    return item.addr == entry.addr && item.marker == entry.marker && entry_ok(entry);
  endfunction

  logic plan_good;

  always_comb begin
    rsf_plan_item_t [PAGE_CELLS-1:0] bulk;
    rsf_plan_item_t [MAX_MODULES-1:0] single;
    logic [PAGE_CELLS-1:0] bulk_class;
    logic [MOD_W-1:0] bulk_om;
    rsf_plan_pairs_t pairs;
    logic [3:0] position;
    logic [QUEUE_W-1:0] queue;
    logic bulk_taken;
    rsf_queue_entry_t [NUM_CLASSES-1:0] head;

    bulk = `RSF_IB_PLAN.u_items.stage_q.bulk_item;
    single = '0;
    single[K-1:0] = `RSF_IB_PLAN.u_items.stage_q.single_item;
    bulk_class = `RSF_IB_PLAN.u_items.stage_q.bulk_class;
    bulk_om = `RSF_IB_PLAN.u_items.stage_q.bulk_om;
    head = `RSF_IB_PLAN.u_items.stage_q.head_entry;
    pairs = plan_pairs(CFG, bulk, single);
    plan_good = 1'b1;

    if (`RSF_IB_PLAN.u_items.stage_q.valid) begin
      plan_good &= phase == 2'd2
          && `RSF_IB_PLAN.u_items.stage_q.bulk_pair == pairs.bulk_pair
          && `RSF_IB_PLAN.u_items.stage_q.bulk_single_pair == pairs.bulk_single_pair[K-1:0]
          && `RSF_IB_PLAN.u_items.stage_q.single_start == pairs.single_start[K-1:0]
          && `RSF_IB_PLAN.u_items.stage_q.bulk_cell == pairs.bulk_cell[K-1:0]
          && `RSF_IB_PLAN.u_items.stage_q.mc_slot[0] == '0
          && 32'(`RSF_IB_PLAN.u_items.stage_q.mc_slot[1])
             == 32'(`RSF_IB_PLAN.u_items.stage_q.mc_read[0]
                    && group_of(CFG, head[0].addr) == group_of(CFG, head[1].addr));
      for (int unsigned om = 0; om < K; om++) begin
        plan_good &= `RSF_IB_PLAN.u_items.stage_q.single_pair[om] == pairs.single_pair[om][K-1:0]
            && `RSF_IB_PLAN.u_items.stage_q.same_cell[om] == pairs.same_cell[om][K-1:0];
      end

      bulk_taken = 1'b0;
      for (int unsigned item = 0; item < PAGE_CELLS; item++) begin
        position = '0;
        for (int unsigned earlier = 0; earlier < item; earlier++) begin
          position += 4'(bulk_class[earlier] == bulk_class[item]);
        end
        queue = QUEUE_W'(2 * 32'(bulk_om) + 32'(bulk_class[item]));
        if (bulk[item].ok) begin
          bulk_taken = 1'b1;
          plan_good &= 32'(bulk_om) < K && bulk[item].queue_index == queue;
          for (int unsigned q = 0; q < 2 * K; q++) begin
            if (32'(queue) == q) begin
              plan_good &= FRONT_W'(position) < front_count[q]
                  && same_entry(bulk[item], front[q][position[2:0]]);
            end
          end
        end
      end

      for (int unsigned om = 0; om < K; om++) begin
        queue = single[om].queue_index;
        if (single[om].ok) begin
          plan_good &= 32'(queue >> 1) == om && !(bulk_taken && 32'(bulk_om) == om);
          for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
            if (32'(queue) == 2 * om + cls) begin
              plan_good &= front_count[2*om+cls] != '0
                  && same_entry(single[om], front[2*om+cls][0]);
            end
          end
        end
      end

      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (`RSF_IB_PLAN.u_items.stage_q.mc_leave[cls]) begin
          plan_good &= `RSF_IB_PLAN.u_items.stage_q.mc_read[cls];
        end
        if (`RSF_IB_PLAN.u_items.stage_q.mc_read[cls]) begin
          plan_good &= front_count[mq_place(CFG, cls)] != '0
              && head[cls] == front[mq_place(CFG, cls)][0];
        end
      end
    end
  end

  a_plan_items :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_good);
`endif

`undef RSF_IB_QUEUES
`undef RSF_IB_PLAN
`undef RSF_IB_WINDOW
