// Proof harness for the input buffer cut at its hand-offs, with each block bound by its contract.
module rsf_input_buffer_contracts_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter int unsigned PORTS  = 2,
    parameter int unsigned CELLS  = 8,
    parameter bit          PACKET = 1'b0
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rsf_mask_t                  mask_i,
    input logic           [PORTS-1:0] cell_valid_i,
    input rsf_cell_meta_t [PORTS-1:0] meta_i,
    input logic           [PORTS-1:0] admit_i,
    input logic           [PORTS-1:0] write_hold_i,
    input logic                       plan_valid_i,
    input rsf_plan_t                  plan_i,
    input rsf_reg_req_t               reg_req_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };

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
  // Cell data does not enter the row accounting.
  rsf_ib_cell_t [PORTS-1:0] port_cell;

  for (genvar p = 0; p < PORTS; p++) begin : g_cell
    assign port_cell[p] = '{meta: meta_i[p], beats: '0};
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
  logic [PORTS-1:0] cell_ready;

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

endmodule
