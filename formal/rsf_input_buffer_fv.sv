// Proof harness for one input buffer with banks cut, driven by free ports and free plans.
module rsf_input_buffer_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,  // four rows a group, so a freed row comes back early
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 4 * NUM_CLASSES + NUM_CLASSES,
    localparam int unsigned ROW_AW  = $clog2(CELLS / PORTS),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input rsf_mask_t                mask_i,
    input logic         [PORTS-1:0] cell_valid_i,
    input rsf_cell_meta_t [PORTS-1:0] meta_i,
    input rsf_seg_info_t [PORTS-1:0] seg_i,
    input logic         [PORTS-1:0] admit_i,
    input logic         [PORTS-1:0] write_hold_i,
    input logic                     plan_valid_i,
    input rsf_plan_t                plan_i,
    input rsf_reg_req_t             reg_req_i
);

`define RSF_IB_QUEUES u_dut.u_queues
`define RSF_IB_PLAN u_dut.u_plan
`define RSF_IB_WINDOW u_dut.window_now_q
`include "rsf_input_buffer_fv.svh"

  // ---------------------------------------------------------------- ENVIRONMENT
  logic [PORTS-1:0] cell_ready;

  // Cells name only ports and OMs of this configuration, and a multicast map is never empty.
  // The input arbiter hands over its plan in phase 1 and names only OMs that exist.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    always_comb begin
      assume (32'(meta_i[p].dest_om) < K);
      assume (32'(meta_i[p].dest_lport) < PORTS);
      assume ((meta_i[p].port_map >> (K * PORTS)) == '0);
      assume (!meta_i[p].mcast || meta_i[p].port_map != '0);
      assume (meta_i[p].mcast || meta_i[p].port_map == '0);
    end
  end

  // A port holds its cell until the buffer takes it.
  logic [PORTS-1:0] waiting_q;
  rsf_cell_meta_t [PORTS-1:0] meta_q;
  rsf_seg_info_t [PORTS-1:0] seg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      meta_q    <= '0;
      seg_q     <= '0;
    end else begin
      waiting_q <= cell_valid_i & ~cell_ready;
      meta_q    <= meta_i;
      seg_q     <= seg_i;
    end
  end

  for (genvar p = 0; p < PORTS; p++) begin : g_hold
    always_comb begin
      if (waiting_q[p]) assume (cell_valid_i[p] && meta_i[p] == meta_q[p] && seg_i[p] == seg_q[p]);
    end
  end

  always_comb begin
    assume (!plan_valid_i || phase == 2'd1);
    assume (!plan_i.bulk_valid || 32'(plan_i.bulk_om) < K);
    assume ((plan_i.direct_valid >> K) == '0);
  end

  // ---------------------------------------------------------------- UNIT
  // Cell data is cut to the segment field of the first beat, which the packet build reads.
  rsf_ib_cell_t [PORTS-1:0] port_cell;

  for (genvar p = 0; p < PORTS; p++) begin : g_cell
    always_comb begin
      port_cell[p] = '{meta: meta_i[p], beats: '0};
      if (PACKET) port_cell[p].beats[0][111:32] = seg_i[p];
    end
  end

  rsf_ib_occupancy_t occupancy;
  rsf_queue_counts_t enq_counts;
  logic credit_valid;
  rsf_queue_counts_t credit;
  logic [NUM_CLASSES-1:0] mc_head_valid;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms;
  rsf_read_tag_t [PORTS-1:0][BANKS_PER_GROUP-1:0] return_tag;
  logic [PORTS-1:0][BANKS_PER_GROUP-1:0][ROW_W-1:0] return_row;
  rsf_link_plan_t link_plan;
  rsf_reg_rsp_t reg_rsp;
  logic frozen;
  logic parity_error;
  logic write_drop;

  rsf_input_buffer #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .im_index_i     (MOD_W'(0)),
      .ram_inject_i   ('0),
      .phase_i        (phase),
      .mask_i         (mask_i),
      .cell_valid_i   (cell_valid_i),
      .cell_ready_o   (cell_ready),
      .cell_i         (port_cell),
      .admit_i        (admit_i),
      .occupancy_o    (occupancy),
      .write_hold_i   (write_hold_i),
      .enq_counts_o   (enq_counts),
      .plan_valid_i   (plan_valid_i),
      .plan_i         (plan_i),
      .credit_valid_o (credit_valid),
      .credit_o       (credit),
      .mc_head_valid_o(mc_head_valid),
      .mc_head_oms_o  (mc_head_oms),
      .return_tag_o   (return_tag),
      .return_row_o   (return_row),
      .link_plan_o    (link_plan),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp),
      .frozen_o       (frozen),
      .parity_error_o (parity_error),
      .write_drop_o   (write_drop)
  );

  // Every pointer is written with good parity, so the buffer never freezes.
  a_never_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !frozen);

  // ---------------------------------------------------------------- ROWS
  // Free rows, writes in flight, queue entries, open packets and planned reads together account
  // for exactly the rows the checker holds.
  logic [CELLS-1:0] held;
  assign held = u_dut.u_input_buffer_sva.held_q;

  // FREE ROWS
  // Every row of a group is exactly one of: never handed out, on the free list or held.
  logic [PORTS-1:0] free_good;

  for (genvar group = 0; group < PORTS; group++) begin : g_free_view
    logic [ROWS-1:0] covered;

    always_comb begin
      logic [ROW_AW:0] stored;
      covered = '0;
      free_good[group] = 32'(u_dut.u_write.init_row_q[group]) <= ROWS
          && 32'(u_dut.u_write.g_free[group].u_free_rows.count_q) <= ROWS
          && 32'(u_dut.u_write.g_free[group].u_free_rows.write_index_q)
             == (32'(u_dut.u_write.g_free[group].u_free_rows.read_index_q)
                 + 32'(u_dut.u_write.g_free[group].u_free_rows.count_q)) % ROWS
          && u_dut.u_write.g_free[group].u_free_rows.pop_valid_q
             == (u_dut.u_write.g_free[group].u_free_rows.count_q != '0)
          && (u_dut.u_write.g_free[group].u_free_rows.push_ready_q
              == (32'(u_dut.u_write.g_free[group].u_free_rows.count_q) != ROWS)
              || (u_dut.u_write.g_free[group].u_free_rows.count_q == '0
                  && held[group*ROWS+:ROWS] == '0))
          && 32'(u_dut.u_write.free_rows_q[group]) + 32'(u_dut.u_write.start_valid_q[group])
             == ROWS - 32'(u_dut.u_write.init_row_q[group])
                + 32'(u_dut.u_write.g_free[group].u_free_rows.count_q);
      for (int unsigned row = 0; row < ROWS; row++) begin
        if (row >= 32'(u_dut.u_write.init_row_q[group])) covered[row] = 1'b1;
      end
      for (int unsigned slot = 0; slot < ROWS; slot++) begin
        stored = u_dut.u_write.g_free[group].u_free_rows.storage_q[slot];
        if ((slot + ROWS - 32'(u_dut.u_write.g_free[group].u_free_rows.read_index_q)) % ROWS
            < 32'(u_dut.u_write.g_free[group].u_free_rows.count_q)) begin
          free_good[group] &= ^stored == 1'b0;
          covered[stored[ROW_AW-1:0]] = 1'b1;
        end
      end
      free_good[group] &= covered == ~held[group*ROWS+:ROWS];
    end
  end

  // WRITES IN FLIGHT
  // A group starts at most one write a cycle and a port moves at most one cell.
  logic links_good;

  always_comb begin
    logic [PORTS-1:0] groups;
    logic [PORTS-1:0] ports;
    links_good = 1'b1;
    groups = '0;
    ports = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (u_dut.u_write.link_valid_q[slot]) begin
        links_good &= 32'(u_dut.u_write.link_group_q[slot]) < PORTS
            && 32'(u_dut.u_write.link_port_q[slot]) < PORTS
            && !groups[u_dut.u_write.link_group_q[slot]]
            && !ports[u_dut.u_write.link_port_q[slot]];
        groups[u_dut.u_write.link_group_q[slot]] = 1'b1;
        ports[u_dut.u_write.link_port_q[slot]] = 1'b1;
      end
    end
    links_good &= groups == u_dut.u_write.start_valid_q;
  end

  // ROW ACCOUNTING
  logic [QUEUES-1:0][DEQ_W-1:0] deq_markers;
  logic [CELLS-1:0] queued_cells;
  logic [CELLS-1:0] dequeued_cells;
  logic [COUNT_W-1:0] queued_count;
  logic [COUNT_W-1:0] dequeued_count;
  logic [COUNT_W-1:0] marker_count;
  logic markers_good;

  assign deq_markers = u_dut.u_plan.u_accept.deq_markers_q;

  always_comb begin
    queued_cells = page_cells;
    dequeued_cells = '0;
    queued_count = page_cell_count;
    dequeued_count = '0;
    marker_count = page_marker_count;
    markers_good = 1'b1;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      queued_cells |= queue_cells[q];
      dequeued_cells |= queue_dequeued[q];
      queued_count += queue_cell_count[q];
      dequeued_count += COUNT_W'(dequeued_cell_count[q]);
      marker_count += queue_marker_count[q];
      markers_good &= dequeued_marker_count[q] == deq_markers[q];
      if (phase != 2'd3) markers_good &= deq_count[q] == '0 && deq_markers[q] == '0;
    end
  end

  // PROPERTIES
  a_free_rows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_good == '1);

  a_links :
  assert property (@(posedge clk_i) disable iff (!rst_ni) links_good);

  a_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starts_good);

  a_markers :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      markers_good && u_dut.u_queues.markers_q == marker_count);

  a_rows_placed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held == (queued_cells | start_cells | hold_cells)
      && 32'(queued_count) - 32'(dequeued_count) + 32'(start_count) + 32'(hold_count)
         == 32'($countones(held)));

  a_dequeued_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd3 || (dequeued_cells == start_cells && dequeued_count == start_count));

  a_pending_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(u_dut.u_input_buffer_sva.pending_q) == (phase == 2'd3 ? 0 : 32'(start_count)));

  a_plan_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.u_plan.u_items.parity_error_q);

  // ---------------------------------------------------------------- COVER
  // A group hands out every row once before it takes one from its free list, so a reused row
  // needs a group filled and one of its rows read.
  logic [PORTS-1:0][ROWS-1:0] returned_q;
  logic [PORTS-1:0] reused;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else begin
      for (int g = 0; g < PORTS; g++) begin
        if (u_dut.free_push[g]) returned_q[g][u_dut.free_row[g]] <= 1'b1;
      end
    end
  end

  for (genvar g = 0; g < PORTS; g++) begin : g_reuse
    assign reused[g] = u_dut.write_valid[g] && returned_q[g][u_dut.write_row[g]];
  end

  c_multicast_linked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.mc_enq != '0);

  c_row_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) reused != '0);

endmodule
