// Stage 1 of the input buffer read plan: multicast heads, planned items and their pairs.
module rsf_input_buffer_plan_items
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    parameter  bit          PACKET     = 1'b0,
    parameter  type         stage_t    = logic,
    localparam int unsigned N          = CFG.ports_per_module,
    localparam int unsigned K          = CFG.modules,
    localparam int unsigned QUEUES     = im_queues(CFG),
    localparam int unsigned FRONT_W    = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W      = $clog2(PAGE_CELLS + 1),
    localparam int unsigned BULK_ITEMS = PAGE_CELLS,
    localparam int unsigned USE_W      = $clog2(BANKS_PER_GROUP + 1),
    localparam int unsigned QCOUNT_W   = PLAN_COUNT_W
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic             [      MOD_W-1:0]                                  im_index_i,
    input  logic             [            1:0]                                  phase_i,
    input  logic                                                                enable_i,
    input  rsf_mask_t                                                           mask_i,
    input  logic                                                                plan_valid_i,
    input  rsf_plan_t                                                           plan_i,
    input  rsf_queue_entry_t [     QUEUES-1:0][PAGE_CELLS-1:0]                  front_i,
    input  logic             [     QUEUES-1:0][   FRONT_W-1:0]                  front_count_i,
    // stage 2
    input  logic             [NUM_CLASSES-1:0][         K-1:0]                  marker_taken_i,
    input  logic             [NUM_CLASSES-1:0][         K-1:0][MC_NUMBER_W-1:0] marker_next_i,
    output stage_t                                                              stage_o,
    output logic                                                                parity_error_o
);

  localparam int unsigned C = CFG.cms;
  localparam int unsigned RUN_W = QCOUNT_W + 1;

  // Bit om of a per-OM set, zero for an OM the build does not have
  function automatic logic om_bit(logic [K-1:0] oms, logic [MOD_W-1:0] om);
    logic [MAX_MODULES-1:0] wide;
    wide = MAX_MODULES'(oms);
    return wide[om];
  endfunction

  // MULTICAST HEADS
  // The head of each multicast queue keeps the set of OMs it has served. Its arrival number is
  // the count of cells of its class that have left, because the queue is in arrival order.
  // passed_q is one past the last marker taken from each unicast queue, never behind
  // departed_q, so it differs from departed_q once the head's copy went at its marker.
  logic [NUM_CLASSES-1:0][K-1:0] sent_q;
  logic [NUM_CLASSES-1:0][MC_NUMBER_W-1:0] departed_q;
  logic [NUM_CLASSES-1:0][K-1:0][MC_NUMBER_W-1:0] passed_q;
  logic [NUM_CLASSES-1:0][K-1:0] head_marked;
  logic [K-1:0] usable;
  logic [NUM_CLASSES-1:0] head_ok;
  rsf_queue_entry_t [NUM_CLASSES-1:0] head_entry;
  logic [NUM_CLASSES-1:0] head_parity_error;
  logic [NUM_CLASSES-1:0][K-1:0] remaining;
  logic [NUM_CLASSES-1:0][K-1:0] removed;
  logic [NUM_CLASSES-1:0][K-1:0] live_oms;
  logic [NUM_CLASSES-1:0][K-1:0] copies;
  logic [NUM_CLASSES-1:0] mc_leave;
  logic [NUM_CLASSES-1:0] mc_read;
  logic [NUM_CLASSES-1:0][USE_W-1:0] mc_slot;

  always_comb begin
    for (int unsigned om = 0; om < K; om++) begin
      usable[om] = mask_i.direct[im_index_i][om] && mask_i.om[om];
    end
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      head_entry[cls] = front_i[mq_place(CFG, cls)][0];
      head_ok[cls] = enable_i && phase_i == 2'd1 && front_count_i[mq_place(CFG, cls)] != '0 &&
          entry_ok(head_entry[cls]);
      head_parity_error[cls] = phase_i == 2'd1 && front_count_i[mq_place(CFG, cls)] != '0 &&
          !entry_ok(head_entry[cls]);
      for (int unsigned om = 0; om < K; om++) begin
        head_marked[cls][om] = passed_q[cls][om] != departed_q[cls];
      end
      remaining[cls] = head_ok[cls] ? head_entry[cls].oms[K-1:0] & ~sent_q[cls] & ~head_marked[cls]
                                    : '0;
      removed[cls] = remaining[cls] & ~usable;
      live_oms[cls] = remaining[cls] & usable;
    end
  end

  // A marker at a queue head is live when its cell heads the multicast queue and still owes
  // this OM a copy, and stale when that copy was given up or its cell has left. A marker of a
  // newer cell is read on its own, or given up when its path is out of service.
  function automatic logic marker_live(rsf_queue_entry_t entry, logic cls, logic [MOD_W-1:0] om);
    return entry.marker && head_ok[cls] && marker_number(entry) == departed_q[cls] &&
        om_bit(live_oms[cls], om);
  endfunction

  function automatic logic marker_newer(rsf_queue_entry_t entry, logic cls);
    logic [MC_NUMBER_W-1:0] age;
    age = departed_q[cls] - marker_number(entry);
    return entry.marker && age[MC_NUMBER_W-1];
  endfunction

  function automatic logic marker_stale(rsf_queue_entry_t entry, logic cls, logic [MOD_W-1:0] om);
    logic [MC_NUMBER_W-1:0] age;
    logic live;
    age  = departed_q[cls] - marker_number(entry);
    live = om_bit(live_oms[cls], om);
    return entry.marker && ((age != '0 && !age[MC_NUMBER_W-1])
        || (age == '0 && head_ok[cls] && !live));
  endfunction

  // STAGE 1: ITEMS AND BULK RUNS
  logic [MOD_W-1:0] bulk_om;
  logic bulk_direct;
  logic [NUM_CLASSES-1:0][RUN_W-1:0] run_length;
  logic [MAX_CMS-1:0] cm_in_service;
  logic [MAX_CMS-1:0][CM_W-1:0] cm_rank;
  rsf_plan_item_t [BULK_ITEMS-1:0] bulk_item;
  logic [BULK_ITEMS-1:0] bulk_class;
  rsf_plan_item_t [K-1:0] single_item;
  logic [K-1:0] single_request;
  logic [QUEUES-1:0][QCOUNT_W-1:0] requested;
  logic [BULK_ITEMS-1:0] bulk_parity_error;
  logic first_live;  // item 0 is a live marker
  logic [K-1:0] single_parity_error;

  assign bulk_om = plan_i.bulk_om;
  assign bulk_direct = plan_i.direct_valid[bulk_om] && !plan_i.direct_drop[bulk_om];

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_run
    assign run_length[cls] = plan_i.bulk_valid
        ? RUN_W'(plan_i.bulk_count[cls]) + RUN_W'(bulk_direct && plan_i.direct_cls[bulk_om] == cls)
        : '0;
  end

  always_comb begin
    cm_in_service = '0;
    cm_in_service[C-1:0] = mask_i.cm[C-1:0];
    for (int unsigned cm = 0; cm < MAX_CMS; cm++) begin
      cm_rank[cm] = '0;
      for (int unsigned lower = 0; lower < cm; lower++) begin
        cm_rank[cm] = cm_rank[cm] + CM_W'(cm_in_service[lower]);
      end
    end
  end

  // Items of the bulk OM in order: the direct cell of the fill, then the CM cells of class 0
  // and of class 1. The direct cell takes the direct link when it is in service, and every
  // other item takes the next CM in service.
  always_comb begin
    logic direct_link;
    logic direct_used;
    logic [RUN_W-1:0] cm_item;
    logic [RUN_W-1:0] position;
    logic [QUEUE_W-1:0] queue_index;
    logic [DEQ_W-1:0] index;
    rsf_queue_entry_t entry;
    logic present;
    logic link_ok;
    logic [LINK_W-1:0] link;
    cm_item = '0;
    position = '0;
    queue_index = '0;
    index = '0;
    entry = '0;
    present = 1'b0;
    link_ok = 1'b0;
    link = '0;
    direct_link = mask_i.direct[im_index_i][bulk_om];
    direct_used = bulk_direct && direct_link;
    bulk_parity_error = '0;
    bulk_item = '0;
    bulk_class = '0;
    first_live = 1'b0;
    if (plan_valid_i) begin
      for (int unsigned item = 0; item < BULK_ITEMS; item++) begin
        cm_item = RUN_W'(item) - RUN_W'(bulk_direct);
        if (bulk_direct && item == 0) begin
          bulk_class[item] = plan_i.direct_cls[bulk_om];
          position = '0;
        end else if (cm_item < RUN_W'(plan_i.bulk_count[0])) begin
          bulk_class[item] = 1'b0;
          position = cm_item + RUN_W'(bulk_direct && !plan_i.direct_cls[bulk_om]);
        end else begin
          bulk_class[item] = 1'b1;
          position = cm_item - RUN_W'(plan_i.bulk_count[0])
                   + RUN_W'(bulk_direct && plan_i.direct_cls[bulk_om]);
        end
        queue_index = QUEUE_W'(uq_index(32'(bulk_om), 32'(bulk_class[item])));
        index = DEQ_W'(position);
        entry = front_i[queue_index][32'(index)%PAGE_CELLS];
        present = FRONT_W'(position) < front_count_i[queue_index];
        link_ok = 1'b0;
        link = '0;
        if (direct_used && item == 0) begin
          link_ok = 1'b1;
          link = LINK_W'(bulk_om);
        end else begin
          for (int unsigned cm = 0; cm < C; cm++) begin
            if (cm_in_service[cm] && 32'(cm_rank[cm]) + 32'(direct_used) == item) begin
              link_ok = 1'b1;
              link = LINK_W'(K + cm);
            end
          end
        end
        // A marker is taken only as the first item of its run, and then ends the run. A copy
        // needs the direct link, a stale or given-up one is only removed.
        bulk_item[item].marker = entry.marker;
        bulk_item[item].copy = marker_newer(entry, bulk_class[item]) && om_bit(usable, bulk_om);
        bulk_item[item].give_up = marker_newer(entry, bulk_class[item]) && !om_bit(usable, bulk_om);
        bulk_item[item].advance = marker_newer(entry, bulk_class[item]) ||
            marker_number(entry) == departed_q[bulk_class[item]];
        bulk_item[item].number = marker_number(entry);
        bulk_item[item].send = 1'b1;
        if (item == 0) begin
          first_live = marker_live(entry, bulk_class[item], bulk_om);
        end
        if (entry.marker) begin
          link_ok = position == '0 &&
              (marker_stale(entry, bulk_class[item], bulk_om) || bulk_item[item].give_up ||
               ((marker_live(entry, bulk_class[item], bulk_om) || bulk_item[item].copy) &&
                direct_link && item == 0));
          if (bulk_item[item].copy) begin
            link = LINK_W'(bulk_om);
          end
        end
        bulk_item[item].ok = enable_i && plan_valid_i
                          && RUN_W'(item) < run_length[0] + run_length[1]
                          && link_ok && present && entry_ok(entry);
        bulk_item[item].queue_index = queue_index;
        bulk_item[item].addr = entry.addr;
        bulk_item[item].link = link;
        bulk_item[item].lport = entry.lport;
        bulk_parity_error[item] = plan_valid_i && present && !entry_ok(entry) &&
            RUN_W'(item) < run_length[0] + run_length[1];
      end
    end
  end

  // Direct cells of the other OMs, and the heads discarded toward OMs out of service.
  always_comb begin
    rsf_queue_entry_t entry;
    logic [QUEUE_W-1:0] queue_index;
    logic link_ok;
    logic drop;
    entry = '0;
    queue_index = '0;
    link_ok = 1'b0;
    drop = 1'b0;
    single_parity_error = '0;
    single_item = '0;
    single_request = '0;
    if (plan_valid_i) begin
      for (int unsigned om = 0; om < K; om++) begin
        queue_index = QUEUE_W'(uq_index(om, 32'(plan_i.direct_cls[om])));
        entry = front_i[queue_index][0];
        drop = plan_i.direct_drop[om];
        single_request[om] = plan_valid_i && plan_i.direct_valid[om]
                          && !(plan_i.bulk_valid && 32'(bulk_om) == om);
        single_item[om].copy = marker_newer(entry, plan_i.direct_cls[om]) && usable[om];
        single_item[om].give_up = marker_newer(entry, plan_i.direct_cls[om]) && !usable[om];
        single_item[om].advance = marker_newer(entry, plan_i.direct_cls[om]) ||
            marker_number(entry) == departed_q[plan_i.direct_cls[om]];
        single_item[om].number = marker_number(entry);
        if (entry.marker) begin
          link_ok = marker_stale(entry, plan_i.direct_cls[om], MOD_W'(om)) || single_item[
              om].give_up || (!drop && (marker_live(entry, plan_i.direct_cls[om], MOD_W'(om)) ||
                                        single_item[om].copy) && mask_i.direct[im_index_i][om]);
        end else begin
          link_ok = drop || mask_i.direct[im_index_i][om];
        end
        single_item[om].ok = enable_i && single_request[om] && link_ok
                          && front_count_i[queue_index] != '0 && entry_ok(entry);
        single_item[om].marker = entry.marker;
        single_item[om].send = !drop;
        single_item[om].queue_index = queue_index;
        single_item[om].addr = entry.addr;
        single_item[om].link = LINK_W'(om);
        single_item[om].lport = entry.lport;
        single_parity_error[om] = single_request[om] && front_count_i[queue_index] != '0 &&
            !entry_ok(entry);
      end
    end
  end

  always_comb begin
    requested = '0;
    if (plan_valid_i) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        requested[uq_index(32'(bulk_om), cls)] = QCOUNT_W'(run_length[cls]);
      end
      for (int unsigned om = 0; om < K; om++) begin
        if (single_request[om]) begin
          requested[single_item[om].queue_index] = requested[single_item[om].queue_index] + 1'b1;
        end
      end
    end
  end

  // MULTICAST READS
  // The copies of a class head are the live markers taken on direct links. Its read is placed
  // before any unicast read, so with one read per class it always finds a start. A head whose
  // last OMs were all removed takes a start only to free its row.

  always_comb begin
    logic [QUEUE_W-1:0] queue_index;
    rsf_queue_entry_t entry;
    logic heads_share_group;
    copies = '0;
    for (int unsigned om = 0; om < K; om++) begin
      queue_index = QUEUE_W'(uq_index(om, 32'(plan_i.direct_cls[om])));
      entry = front_i[queue_index][0];
      if (single_item[om].ok && marker_live(
              entry, plan_i.direct_cls[om], MOD_W'(om)
          ) && single_item[om].send) begin
        copies[plan_i.direct_cls[om]][om] = 1'b1;
      end
    end
    // A marker taken as item 0 sits at position 0, so its entry is the queue head.
    if (bulk_item[0].ok && bulk_item[0].marker && 32'(bulk_om) < K && first_live) begin
      copies[bulk_class[0]] = copies[bulk_class[0]] | K'(MAX_MODULES'(1) << bulk_om);
    end
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      mc_leave[cls] = head_ok[cls] && (live_oms[cls] & ~copies[cls]) == '0;
      mc_read[cls]  = head_ok[cls] && (copies[cls] != '0 || mc_leave[cls]);
    end
    mc_slot = '0;
    heads_share_group = group_of(CFG, head_entry[0].addr) == group_of(CFG, head_entry[1].addr);
    mc_slot[1] = USE_W'(mc_read[0] && heads_share_group);
  end

  // PAIRS OF ITEMS
  // Which earlier reads share an item's group, and which singles copy the same cell, are known
  // in stage 1, so they are registered with the items and stage 2 only gates them with its
  // decisions.
  rsf_plan_item_t [MAX_MODULES-1:0] pair_singles;
  rsf_plan_pairs_t pairs;

  always_comb begin
    pair_singles = '0;
    pair_singles[K-1:0] = single_item;
  end

  assign pairs = plan_pairs(CFG, bulk_item, pair_singles);

  // STAGE 1 REGISTERS
  stage_t stage;
  stage_t stage_q;
  logic [K-1:0][K-1:0] single_pair;
  logic [K-1:0][K-1:0] same_cell;

  for (genvar om = 0; om < K; om++) begin : g_pairs
    assign single_pair[om] = pairs.single_pair[om][K-1:0];
    assign same_cell[om]   = pairs.same_cell[om][K-1:0];
  end

  assign stage = '{
          valid: 1'b1,
          bulk_item: bulk_item,
          bulk_class: bulk_class,
          bulk_om: plan_i.bulk_valid ? bulk_om : '0,
          single_item: single_item,
          requested: requested,
          mc_read: mc_read,
          mc_leave: mc_leave,
          copies: copies,
          removed: removed,
          mc_slot: mc_slot,
          head_entry: head_entry,
          bulk_pair: pairs.bulk_pair,
          bulk_single_pair: pairs.bulk_single_pair[K-1:0],
          single_pair: single_pair,
          same_cell: same_cell,
          single_start: pairs.single_start[K-1:0],
          bulk_cell: pairs.bulk_cell[K-1:0]
      };

  // The markers taken by stage 2 are registered in phase 2 and the heads move in phase 3,
  // because the accept logic behind them leaves no time for the compare and load. The heads
  // are read again only in phase 1, and stage_q keeps its fields until then.
  logic head_update_q;
  logic [NUM_CLASSES-1:0][K-1:0] marker_taken_q;
  logic [NUM_CLASSES-1:0][K-1:0][MC_NUMBER_W-1:0] marker_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q        <= '0;
      head_update_q  <= 1'b0;
      marker_taken_q <= '0;
      marker_next_q  <= '0;
      sent_q         <= '0;
      departed_q     <= '0;
      passed_q       <= '0;
    end else begin
      if (phase_i == 2'd1) begin
        stage_q <= stage;
      end else begin
        stage_q.valid <= 1'b0;
      end

      head_update_q <= stage_q.valid && phase_i == 2'd2;
      if (stage_q.valid && phase_i == 2'd2) begin
        marker_taken_q <= marker_taken_i;
        marker_next_q  <= marker_next_i;
      end

      if (head_update_q) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if (stage_q.mc_leave[cls]) begin
            sent_q[cls] <= '0;
            departed_q[cls] <= departed_q[cls] + 1'b1;
          end else begin
            sent_q[cls] <= sent_q[cls] | stage_q.copies[cls] | stage_q.removed[cls];
          end
          for (int unsigned om = 0; om < K; om++) begin
            if (marker_taken_q[cls][om]) begin
              passed_q[cls][om] <= marker_next_q[cls][om];
            end else if (stage_q.mc_leave[cls] && passed_q[cls][om] == departed_q[cls]) begin
              passed_q[cls][om] <= departed_q[cls] + 1'b1;
            end
          end
        end
      end
    end
  end

  assign stage_o = stage_q;

  // PARITY
  // The freeze follows a cycle later, which the stage 2 reads do not depend on.
  logic parity_error_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= |bulk_parity_error || |single_parity_error || |head_parity_error;
    end
  end

  assign parity_error_o = parity_error_q;

  // The arbiter sends no multicast direct cells.
  logic unused_plan_bits;
  assign unused_plan_bits = ^plan_i.direct_mcast;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_plan_phase :
  assert property (plan_valid_i |-> phase_i == 2'd1);
  a_heads_move_in_phase_3 :
  assert property (head_update_q |-> phase_i == 2'd3 && !stage_q.valid);
  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_mc_checks
    a_copies_live :
    assert property (phase_i == 2'd1 |-> (copies[cls] & ~live_oms[cls]) == '0);
  end
  a_one_class_per_link :
  assert property (phase_i == 2'd1 |-> (copies[0] & copies[1]) == '0);
  // Open packets of the packet build close on top of the multicast admission limit.
  localparam int unsigned MCAST_BOUND = mcast_limit(CFG) + (PACKET ? N * pkt_max_cells(CFG) : 0);
  for (genvar om = 0; om < K; om++) begin : g_copy_checks
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_passed
      a_passed_ahead :
      assert property (32'(MC_NUMBER_W'(passed_q[cls][om] - departed_q[cls])) <= MCAST_BOUND);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
