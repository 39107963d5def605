// Proof harness for one input buffer with banks cut, driven by free ports and free plans.
module rsf_input_buffer_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS = 2,
    parameter  int unsigned CELLS = 16,
    parameter  bit          PACKET = 1'b0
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

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };
  localparam int unsigned K = CFG.modules;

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

  // ---------------------------------------------------------------- COVER
  c_multicast_linked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.mc_enq != '0);

endmodule
