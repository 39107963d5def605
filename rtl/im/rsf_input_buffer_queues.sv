// Queues of an input buffer with their shared page RAM and page free list.
module rsf_input_buffer_queues
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned N       = CFG.ports_per_module,
    localparam int unsigned QUEUES  = im_queues(CFG),
    localparam int unsigned ROW_AW  = $clog2(CFG.ib_cells / CFG.ports_per_module),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned ENQ_W   = $clog2(WRITES_PER_CYCLE + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1),
    localparam int unsigned CELLS_W = CELL_ADDR_W + 2
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic              [                 1:0]                  phase_i,
    input  logic                                                      enable_i,
    // enqueue, in order
    input  logic              [WRITES_PER_CYCLE-1:0]                  enq_valid_i,
    input  logic              [WRITES_PER_CYCLE-1:0][    QUEUE_W-1:0] enq_queue_i,
    input  rsf_queue_entry_t  [WRITES_PER_CYCLE-1:0]                  enq_entry_i,
    input  rsf_seg_info_t     [WRITES_PER_CYCLE-1:0]                  enq_seg_i,
    // rows of broken packets (packet build)
    input  logic              [               N-1:0]                  free_busy_i,
    output logic              [               N-1:0]                  free_valid_o,
    output logic              [               N-1:0][     ROW_AW-1:0] free_row_o,
    output logic              [               N-1:0][    LPORT_W-1:0] free_port_o,
    output logic              [            ENQ_W-1:0]                 discards_o,
    // dequeue
    input  logic              [          QUEUES-1:0][      DEQ_W-1:0] deq_count_i,
    input  logic              [          QUEUES-1:0][      DEQ_W-1:0] deq_markers_i,
    output rsf_queue_entry_t  [          QUEUES-1:0][ PAGE_CELLS-1:0] front_o,
    output logic              [          QUEUES-1:0][    FRONT_W-1:0] front_count_o,
    // arbiter view
    output rsf_queue_counts_t                                         enq_counts_o,
    output logic              [     NUM_CLASSES-1:0]                  mc_head_valid_o,
    output logic              [     NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms_o,
    // placement, by queue number
    output logic              [       IM_QUEUES-1:0]                  tail_open_o,
    output logic              [       IM_QUEUES-1:0]                  tail_open_next_o,
    output logic              [               N-1:0]                  hold_room_o,
    // status
    output logic              [         CELLS_W-1:0]                  cells_o,
    output logic              [   NUM_CLASSES-1:0][            ENQ_W-1:0] mc_enq_o,
    output logic              [   NUM_CLASSES-1:0][          CELLS_W-1:0] mc_closed_o,
    output logic                                                      parity_error_o
);

  localparam int unsigned K = CFG.modules;
  // In the packet build the open packets of the n ports can close on top of the multicast
  // limit, so the page RAM also keeps room for the markers of nM cells.
  localparam int unsigned OPEN_MCAST = PACKET ? N * pkt_max_cells(CFG) : 0;
  localparam int unsigned PAGES = CFG.ib_cells / PAGE_CELLS + 2 * QUEUES
      + mcast_limit(CFG) * K / PAGE_CELLS + (OPEN_MCAST * K + PAGE_CELLS - 1) / PAGE_CELLS;
  localparam int unsigned PAGE_W = $clog2(PAGES);
  localparam int unsigned PTR_W = PAGE_W + 1;
  localparam int unsigned PAGE_ROW_W = PAGE_CELLS * ENTRY_W + PTR_W;
  localparam int unsigned QUEUE_INDEX_W = $clog2(QUEUES);
  localparam int unsigned PAGE_INIT_W = PAGE_W + 1;
  localparam logic [PAGE_INIT_W-1:0] PAGE_LIMIT = PAGE_INIT_W'(PAGES);
  localparam int unsigned ENQ_COUNT_W = 4;

  typedef logic [PTR_W-1:0] page_ptr_t;

  typedef struct packed {
    page_ptr_t next;
    rsf_queue_entry_t [PAGE_CELLS-1:0] entries;
  } page_row_t;

  // PACKET HOLD
  // The packet build keeps every cell out of the queues until its packet is complete.
  logic [WRITES_PER_CYCLE-1:0] link_valid;
  logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] link_queue;
  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] link_entry;
  logic [NUM_CLASSES-1:0][CELLS_W-1:0] mc_closed;
  logic [CELLS_W-1:0] held_cells;
  logic hold_parity_error;

  if (PACKET) begin : g_packet
    rsf_pkt_hold #(
        .CFG(CFG)
    ) u_hold (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .phase_i       (phase_i),
        .enable_i      (enable_i),
        .tail_open_i   (tail_open_o),
        .in_valid_i    (enq_valid_i),
        .in_queue_i    (enq_queue_i),
        .in_entry_i    (enq_entry_i),
        .in_seg_i      (enq_seg_i),
        .link_valid_o  (link_valid),
        .link_queue_o  (link_queue),
        .link_entry_o  (link_entry),
        .free_busy_i   (free_busy_i),
        .free_valid_o  (free_valid_o),
        .free_row_o    (free_row_o),
        .free_port_o   (free_port_o),
        .room_o        (hold_room_o),
        .closed_mcast_o(mc_closed),
        .held_cells_o  (held_cells),
        .discards_o    (discards_o),
        .parity_error_o(hold_parity_error)
    );
  end else begin : g_cell
    assign link_valid = enq_valid_i;
    assign link_queue = enq_queue_i;
    assign link_entry = enq_entry_i;
    assign mc_closed = '0;
    assign held_cells = '0;
    assign hold_parity_error = 1'b0;
    assign free_valid_o = '0;
    assign free_row_o = '0;
    assign free_port_o = '0;
    assign hold_room_o = '1;
    assign discards_o = '0;

    logic unused_packet_inputs;
    assign unused_packet_inputs = ^{enq_seg_i, free_busy_i};
  end

  // MULTICAST NUMBERS
  // Each multicast cell takes the next arrival number of its class, and its markers carry it.
  logic [NUM_CLASSES-1:0][MC_NUMBER_W-1:0] mc_number_q;
  logic [WRITES_PER_CYCLE-1:0] slot_mcast;
  logic [WRITES_PER_CYCLE-1:0] slot_cls;
  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] slot_marker;
  logic [NUM_CLASSES-1:0][ENQ_W-1:0] mc_enq;

  always_comb begin
    rsf_queue_entry_t marker;
    mc_enq = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      slot_mcast[slot] = link_valid[slot] && 32'(link_queue[slot]) >= 2 * MAX_MODULES;
      slot_cls[slot] = link_queue[slot][0];
      marker = '0;
      marker.marker = 1'b1;
      {marker.oms, marker.lport} = mc_number_q[slot_cls[slot]]
          + MC_NUMBER_W'(mc_enq[slot_cls[slot]]);
      marker.addr = link_entry[slot].addr;
      slot_marker[slot] = seal_entry(marker);
      if (slot_mcast[slot]) begin
        mc_enq[slot_cls[slot]] = mc_enq[slot_cls[slot]] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mc_number_q <= '0;
    end else begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        mc_number_q[cls] <= mc_number_q[cls] + MC_NUMBER_W'(mc_enq[cls]);
      end
    end
  end

  // ENQUEUE SORT
  // A multicast cell also puts a marker into the unicast queue of each OM in its set.
  logic [QUEUES-1:0][ENQ_W-1:0] enq_count;
  logic [QUEUES-1:0][ENQ_W-1:0] enq_markers;
  rsf_queue_entry_t [QUEUES-1:0][WRITES_PER_CYCLE-1:0] enq_entries;

  always_comb begin
    enq_count   = '0;
    enq_markers = '0;
    enq_entries = '0;
    for (int unsigned queue_index = 0; queue_index < QUEUES; queue_index++) begin
      for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
        if (link_valid[slot] && 32'(link_queue[slot]) == queue_number(CFG, queue_index)) begin
          enq_entries[queue_index][32'(enq_count[queue_index])%WRITES_PER_CYCLE] = link_entry[slot];
          enq_count[queue_index] = enq_count[queue_index] + 1'b1;
        end else if (queue_index < 2 * K && slot_mcast[slot]
            && slot_cls[slot] == queue_index[0] && link_entry[slot].oms[queue_index/2]) begin
          enq_entries[queue_index][32'(enq_count[queue_index])%WRITES_PER_CYCLE] =
              slot_marker[slot];
          enq_count[queue_index] = enq_count[queue_index] + 1'b1;
          enq_markers[queue_index] = enq_markers[queue_index] + 1'b1;
        end
      end
    end
  end

  // MARKER COUNT
  logic [CELLS_W-1:0] markers_q;
  logic [CELLS_W-1:0] markers_in;
  logic [CELLS_W-1:0] markers_out;

  always_comb begin
    markers_in  = '0;
    markers_out = '0;
    for (int unsigned queue_index = 0; queue_index < QUEUES; queue_index++) begin
      markers_in  = markers_in + CELLS_W'(enq_markers[queue_index]);
      markers_out = markers_out + CELLS_W'(deq_markers_i[queue_index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      markers_q <= '0;
    end else begin
      markers_q <= markers_q + markers_in - markers_out;
    end
  end

  assign mc_enq_o = mc_enq;
  assign mc_closed_o = mc_closed;

  // QUEUES
  logic [QUEUES-1:0] flush_req;
  logic [QUEUES-1:0] flush_urgent;
  logic [QUEUES-1:0] flush_grant;
  page_ptr_t [QUEUES-1:0] flush_page;
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] flush_entries;
  logic [QUEUES-1:0] refill_req;
  logic [QUEUES-1:0] refill_grant;
  page_ptr_t [QUEUES-1:0] refill_page;
  logic [QUEUES-1:0] refill_valid;
  logic [QUEUES-1:0][CELLS_W-1:0] queue_cells;
  logic [QUEUES-1:0] queue_parity_error;
  logic [QUEUES-1:0] tail_open;
  logic [QUEUES-1:0] tail_open_next;
  page_ptr_t new_spare;
  page_row_t read_row;

  for (genvar queue_index = 0; queue_index < QUEUES; queue_index++) begin : g_queue
    rsf_input_buffer_queue #(
        .PAGE_W     (PAGE_W),
        .FIRST_SPARE(queue_index)
    ) u_queue (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .enable_i        (enable_i),
        .enq_count_i     (enq_count[queue_index]),
        .enq_entry_i     (enq_entries[queue_index]),
        .deq_count_i     (deq_count_i[queue_index]),
        .front_o         (front_o[queue_index]),
        .front_count_o   (front_count_o[queue_index]),
        .flush_req_o     (flush_req[queue_index]),
        .flush_urgent_o  (flush_urgent[queue_index]),
        .flush_grant_i   (flush_grant[queue_index]),
        .flush_page_o    (flush_page[queue_index]),
        .flush_entries_o (flush_entries[queue_index]),
        .new_spare_i     (new_spare),
        .refill_req_o    (refill_req[queue_index]),
        .refill_grant_i  (refill_grant[queue_index]),
        .refill_page_o   (refill_page[queue_index]),
        .refill_valid_i  (refill_valid[queue_index]),
        .refill_entries_i(read_row.entries),
        .refill_next_i   (read_row.next),
        .tail_open_o     (tail_open[queue_index]),
        .tail_open_next_o(tail_open_next[queue_index]),
        .cells_o         (queue_cells[queue_index]),
        .parity_error_o  (queue_parity_error[queue_index])
    );
  end

  // Tail flags by queue number. Numbers of OMs the build does not have read as closed.
  always_comb begin
    tail_open_o = '0;
    tail_open_next_o = '0;
    for (int unsigned queue_index = 0; queue_index < QUEUES; queue_index++) begin
      tail_open_o[queue_number(CFG, queue_index)] = tail_open[queue_index];
      tail_open_next_o[queue_number(CFG, queue_index)] = tail_open_next[queue_index];
    end
  end

  // PAGE FREE LIST
  // Pages 0 to QUEUES - 1 start as the spares of the queues. The rest are handed out by a
  // counter until it runs out, then from the FIFO of freed pages.
  logic [PAGE_INIT_W-1:0] page_init_q;
  logic page_from_init;
  logic page_available;
  logic free_push;
  logic free_pop;
  logic free_pop_valid;
  page_ptr_t free_head;
  page_ptr_t freed_page_q;
  logic freed_valid_q;
  logic unused_free_ready;
  logic [$clog2(PAGES+1)-1:0] unused_free_count;

  assign page_from_init = page_init_q < PAGE_LIMIT;
  assign page_available = page_from_init || free_pop_valid;
  assign new_spare = page_from_init ? {^page_init_q[PAGE_W-1:0], page_init_q[PAGE_W-1:0]}
                                    : free_head;
  assign free_pop = |flush_grant && !page_from_init;
  assign free_push = freed_valid_q;

  rsf_fifo #(
      .T    (page_ptr_t),
      .DEPTH(PAGES)
  ) u_page_free (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(free_push),
      .push_ready_o(unused_free_ready),
      .push_data_i (freed_page_q),
      .pop_valid_o (free_pop_valid),
      .pop_ready_i (free_pop),
      .pop_data_o  (free_head),
      .count_o     (unused_free_count)
  );

  // FLUSH AND REFILL PICKS
  logic [QUEUE_INDEX_W-1:0] flush_ptr_q;
  logic [QUEUE_INDEX_W-1:0] refill_ptr_q;
  logic urgent_valid;
  logic [QUEUE_INDEX_W-1:0] urgent_index;
  logic [QUEUES-1:0] urgent_onehot;
  logic flush_valid;
  logic [QUEUE_INDEX_W-1:0] flush_any_index;
  logic [QUEUES-1:0] flush_any_onehot;
  logic [QUEUE_INDEX_W-1:0] flush_index;
  logic refill_valid_pick;
  logic [QUEUE_INDEX_W-1:0] refill_index;
  logic [QUEUES-1:0] refill_onehot;

  rsf_rr_pick #(
      .N(QUEUES)
  ) u_urgent_pick (
      .req_i   (flush_urgent),
      .ptr_i   (flush_ptr_q),
      .valid_o (urgent_valid),
      .index_o (urgent_index),
      .onehot_o(urgent_onehot)
  );

  rsf_rr_pick #(
      .N(QUEUES)
  ) u_flush_pick (
      .req_i   (flush_req),
      .ptr_i   (flush_ptr_q),
      .valid_o (flush_valid),
      .index_o (flush_any_index),
      .onehot_o(flush_any_onehot)
  );

  rsf_rr_pick #(
      .N(QUEUES)
  ) u_refill_pick (
      .req_i   (refill_req),
      .ptr_i   (refill_ptr_q),
      .valid_o (refill_valid_pick),
      .index_o (refill_index),
      .onehot_o(refill_onehot)
  );

  assign flush_index = urgent_valid ? urgent_index : flush_any_index;
  assign flush_grant = (page_available && flush_valid)
                     ? (urgent_valid ? urgent_onehot : flush_any_onehot) : '0;
  assign refill_grant = refill_onehot;

  function automatic logic [QUEUE_INDEX_W-1:0] next_queue(logic [QUEUE_INDEX_W-1:0] index);
    return (32'(index) == QUEUES - 1) ? '0 : index + 1'b1;
  endfunction

  // PAGE RAM
  page_row_t write_row;
  logic [QUEUE_INDEX_W-1:0] refill_queue_q;
  logic refill_return_q;
  logic [PAGE_ROW_W-1:0] read_data;

  assign write_row.next = new_spare;
  assign write_row.entries = flush_entries[flush_index];
  assign read_row = page_row_t'(read_data);

  rsf_ram_1r1w #(
      .WIDTH(PAGE_ROW_W),
      .DEPTH(PAGES)
  ) u_page_ram (
      .clk_i  (clk_i),
      .we_i   (|flush_grant),
      .waddr_i(flush_page[flush_index][PAGE_W-1:0]),
      .wdata_i(write_row),
      .re_i   (refill_valid_pick),
      .raddr_i(refill_page[refill_index][PAGE_W-1:0]),
      .rdata_o(read_data)
  );

  always_comb begin
    refill_valid = '0;
    refill_valid[refill_queue_q] = refill_return_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      page_init_q     <= PAGE_INIT_W'(QUEUES);
      flush_ptr_q     <= '0;
      refill_ptr_q    <= '0;
      refill_queue_q  <= '0;
      refill_return_q <= 1'b0;
      freed_page_q    <= '0;
      freed_valid_q   <= 1'b0;
    end else begin
      if (|flush_grant && page_from_init) begin
        page_init_q <= page_init_q + 1'b1;
      end
      if (|flush_grant) begin
        flush_ptr_q <= next_queue(flush_index);
      end
      if (refill_valid_pick) begin
        refill_ptr_q   <= next_queue(refill_index);
        refill_queue_q <= refill_index;
        freed_page_q   <= refill_page[refill_index];
      end
      refill_return_q <= refill_valid_pick;
      freed_valid_q   <= refill_valid_pick;
    end
  end

  // ENQUEUE COUNTS
  logic [QUEUES-1:0][ENQ_COUNT_W-1:0] enq_acc_q;
  rsf_queue_counts_t enq_counts_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enq_acc_q    <= '0;
      enq_counts_q <= '0;
    end else begin
      for (int unsigned queue_index = 0; queue_index < QUEUES; queue_index++) begin
        if (phase_i == 2'd2) begin
          enq_acc_q[queue_index] <= '0;
          enq_counts_q.count[queue_number(CFG, queue_index)] <=
              enq_acc_q[queue_index] + ENQ_COUNT_W'(enq_count[queue_index]);
        end else begin
          enq_acc_q[queue_index] <= enq_acc_q[queue_index] + ENQ_COUNT_W'(enq_count[queue_index]);
        end
      end
    end
  end

  assign enq_counts_o = (phase_i == 2'd3) ? enq_counts_q : '0;

  // STATUS
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_mc_head
    assign mc_head_valid_o[cls] = front_count_o[mq_place(CFG, cls)] != '0;
    assign mc_head_oms_o[cls]   = front_o[mq_place(CFG, cls)][0].oms;
  end

  // Markers are entries but not cells.
  logic [CELLS_W-1:0] entries_total;

  always_comb begin
    entries_total = '0;
    for (int unsigned queue_index = 0; queue_index < QUEUES; queue_index++) begin
      entries_total = entries_total + queue_cells[queue_index];
    end
  end

  // Cells held for open packets count as queued, so free rows plus queued cells stay at the
  // capacity.
  assign cells_o = entries_total - markers_q + held_cells;

  // PARITY
  // Page pointer errors are reported a cycle after the use, because the flush and refill picks
  // leave no time for the output. Every page pointer is sealed where it is made, so only an
  // upset fails these checks. The held entries can carry an injected flip, and their check stays
  // in the cycle of use.
  logic pointer_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_error_q <= 1'b0;
    end else begin
      pointer_error_q <= |queue_parity_error || (free_pop && !(^free_head == 1'b0));
    end
  end

  assign parity_error_o = pointer_error_q || hold_parity_error;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pages_last :
  assert property (|flush_req |-> page_available);
  a_free_push_room :
  assert property (free_push |-> unused_free_ready);
  a_one_flush :
  assert property ($onehot0(flush_grant));
  a_enq_frame :
  assert property (phase_i == 2'd3 |-> enq_acc_q == '0);
  for (genvar queue_index = 0; queue_index < QUEUES; queue_index++) begin : g_marker_checks
    a_markers_dequeued :
    assert property (deq_markers_i[queue_index] <= deq_count_i[queue_index]);
    a_enqueue_bound :
    assert property (32'(enq_count[queue_index]) <= WRITES_PER_CYCLE);
  end
  a_markers_within_entries :
  assert property (markers_q <= entries_total);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
