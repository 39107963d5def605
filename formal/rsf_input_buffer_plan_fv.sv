// Proof harness for the input-buffer read plan alone, driven by free fronts and free plans.
module rsf_input_buffer_plan_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 4 * NUM_CLASSES + NUM_CLASSES,
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                enable_i,
    input rsf_mask_t                                           mask_i,
    input logic                                                plan_valid_i,
    input rsf_plan_t                                           plan_i,
    input rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0]       front_i,
    input logic             [QUEUES-1:0][   FRONT_W-1:0]       front_count_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };
  localparam int unsigned K = CFG.modules;
  localparam int unsigned DEQ_W = $clog2(PAGE_CELLS + 1);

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

  // ---------------------------------------------------------------- ENVIRONMENT
  // The input arbiter hands over its plan in phase 1 and names only OMs that exist, and a frozen
  // buffer stays frozen. Injection is tied off as in the bounded buffer proof, so every entry
  // in view has good parity.
  // The queues keep every front within FRONT_CELLS, with cells in range and markers only in
  // unicast queues. Their contract does not give this, so it is assumed here.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b1;
    else enable_q <= enable_i;
  end

  always_comb begin
    assume (enable_q || !enable_i);
    assume (!plan_valid_i || phase == 2'd1);
    assume (!plan_i.bulk_valid || 32'(plan_i.bulk_om) < K);
    assume ((plan_i.direct_valid >> K) == '0);
    for (int unsigned q = 0; q < QUEUES; q++) begin
      assume (32'(front_count_i[q]) <= FRONT_CELLS);
      for (int unsigned i = 0; i < PAGE_CELLS; i++) begin
        if (32'(front_count_i[q]) > i) begin
          assume (entry_ok(front_i[q][i]) && 32'(front_i[q][i].addr) < CELLS);
          assume (q < 2 * K || !front_i[q][i].marker);
        end
      end
    end
  end

  // ---------------------------------------------------------------- UNIT
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_markers;
  logic credit_valid;
  rsf_queue_counts_t credit;
  rsf_read_start_t [PORTS-1:0][BANKS_PER_GROUP-1:0] starts;
  logic starts_slot;
  rsf_link_plan_t link_plan;
  logic parity_error;
  logic [MOD_W+1:0] mc_no_path;
  logic [MOD_W:0] om_drops;

  rsf_input_buffer_plan #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .im_index_i    (MOD_W'(0)),
      .phase_i       (phase),
      .enable_i      (enable_i),
      .mask_i        (mask_i),
      .plan_valid_i  (plan_valid_i),
      .plan_i        (plan_i),
      .front_i       (front_i),
      .front_count_i (front_count_i),
      .deq_count_o   (deq_count),
      .deq_markers_o (deq_markers),
      .credit_valid_o(credit_valid),
      .credit_o      (credit),
      .starts_o      (starts),
      .starts_slot_o (starts_slot),
      .link_plan_o   (link_plan),
      .parity_error_o(parity_error),
      .mc_no_path_o  (mc_no_path),
      .om_drops_o    (om_drops)
  );

  // ---------------------------------------------------------------- STRUCTURE
  // The release starts of a plan name exactly the cells it dequeues, and those still to come
  // are the cells the contract holds as pending.
  localparam int unsigned ROWS = CELLS / PORTS;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned COUNT_W = CELL_ADDR_W + 2;

  logic [CELLS-1:0] pending;
  logic [CELLS-1:0] dequeued;
  logic [BANKS_PER_GROUP-1:0] window;

  assign pending  = u_dut.u_plan_contract.pending_q;
  assign dequeued = u_dut.u_plan_contract.dequeued;
  assign window   = u_dut.u_plan_contract.window_q;

  // READS PLANNED
  // Slot k of the window starts in phase k - 1, so in phase 3 all four starts are still to
  // come and in phase p those after slot p are.
  logic [CELLS-1:0] start_cells;
  logic [COUNT_W-1:0] start_count;
  logic starts_good;

  always_comb begin
    rsf_read_start_t start;
    start_cells = '0;
    start_count = '0;
    starts_good = 1'b1;
    for (int unsigned group = 0; group < PORTS; group++) begin
      for (int unsigned slot = 0; slot < BANKS_PER_GROUP; slot++) begin
        start = u_dut.u_accept.starts_q[group][slot];
        if (start.valid) starts_good &= 32'(start.addr) < CELLS && 32'(start.addr) / ROWS == group;
        if ((phase == 2'd3 || slot > 32'(phase)) && start.valid && start.release_row) begin
          start_count += 1'b1;
          start_cells |= CELLS'(1) << (group * ROWS + 32'(start.addr[ROW_AW-1:0]));
        end
      end
    end
    starts_good &= window == BANKS_PER_GROUP'(1) << WINDOW_W'(phase + 2'd1)
        || (window == '0 && u_dut.u_accept.starts_q == '0);
  end

  // DEQUEUES
  logic [COUNT_W-1:0] dequeued_count;
  logic dequeue_good;

  always_comb begin
    dequeued_count = '0;
    dequeue_good = 1'b1;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      dequeued_count += COUNT_W'(deq_count[q]) - COUNT_W'(deq_markers[q]);
      if (phase != 2'd3) dequeue_good &= deq_count[q] == '0 && deq_markers[q] == '0;
    end
  end

  // PLAN STAGE
  // In phase 2 the items registered in phase 1 still name the fronts they were taken from,
  // because nothing leaves a front before phase 3.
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

    bulk = u_dut.u_items.stage_q.bulk_item;
    single = '0;
    single[K-1:0] = u_dut.u_items.stage_q.single_item;
    bulk_class = u_dut.u_items.stage_q.bulk_class;
    bulk_om = u_dut.u_items.stage_q.bulk_om;
    head = u_dut.u_items.stage_q.head_entry;
    pairs = plan_pairs(CFG, bulk, single);
    plan_good = 1'b1;

    if (u_dut.u_items.stage_q.valid) begin
      plan_good &= phase == 2'd2
          && u_dut.u_items.stage_q.bulk_pair == pairs.bulk_pair
          && u_dut.u_items.stage_q.bulk_single_pair == pairs.bulk_single_pair[K-1:0]
          && u_dut.u_items.stage_q.single_start == pairs.single_start[K-1:0]
          && u_dut.u_items.stage_q.bulk_cell == pairs.bulk_cell[K-1:0]
          && u_dut.u_items.stage_q.mc_slot[0] == '0
          && 32'(u_dut.u_items.stage_q.mc_slot[1])
             == 32'(u_dut.u_items.stage_q.mc_read[0]
                    && group_of(CFG, head[0].addr) == group_of(CFG, head[1].addr));
      for (int unsigned om = 0; om < K; om++) begin
        plan_good &= u_dut.u_items.stage_q.single_pair[om] == pairs.single_pair[om][K-1:0]
            && u_dut.u_items.stage_q.same_cell[om] == pairs.same_cell[om][K-1:0];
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
              plan_good &= FRONT_W'(position) < front_count_i[q]
                  && same_entry(bulk[item], front_i[q][position[2:0]]);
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
              plan_good &= front_count_i[2*om+cls] != '0
                  && same_entry(single[om], front_i[2*om+cls][0]);
            end
          end
        end
      end

      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (u_dut.u_items.stage_q.mc_leave[cls]) begin
          plan_good &= u_dut.u_items.stage_q.mc_read[cls];
        end
        if (u_dut.u_items.stage_q.mc_read[cls]) begin
          plan_good &= front_count_i[mq_place(CFG, cls)] != '0
              && head[cls] == front_i[mq_place(CFG, cls)][0];
        end
      end
    end
  end

  // ---------------------------------------------------------------- PROPERTIES
  a_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starts_good);

  a_dequeues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dequeue_good);

  a_dequeued_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd3 || (dequeued == start_cells && dequeued_count == start_count));

  a_pending_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending == (phase == 2'd3 ? '0 : start_cells)
      && 32'($countones(start_cells)) == 32'(start_count));

  a_plan_items :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_good);

endmodule
