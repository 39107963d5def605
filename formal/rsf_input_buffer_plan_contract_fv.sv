// Proof harness for the input-buffer read plan alone, with fronts that keep its contract's takes.
module rsf_input_buffer_plan_contract_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 2 * 4 + NUM_CLASSES,
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1)
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic                                          enable_i,
    input rsf_mask_t                                     mask_i,
    input logic                                          plan_valid_i,
    input rsf_plan_t                                     plan_i,
    input rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front_i,
    input logic             [QUEUES-1:0][   FRONT_W-1:0] front_count_i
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
  // The input arbiter hands over its plan in phase 1 and names only OMs that exist. A front
  // holds at most two pages.
  always_comb begin
    assume (!plan_valid_i || phase == 2'd1);
    assume (!plan_i.bulk_valid || 32'(plan_i.bulk_om) < K);
    assume ((plan_i.direct_valid >> K) == '0);
    for (int q = 0; q < QUEUES; q++) assume (32'(front_count_i[q]) <= FRONT_CELLS);
  end

  // ---------------------------------------------------------------- UNIT
  logic [QUEUES-1:0][$clog2(PAGE_CELLS+1)-1:0] deq_count;
  logic [QUEUES-1:0][$clog2(PAGE_CELLS+1)-1:0] deq_markers;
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

endmodule
