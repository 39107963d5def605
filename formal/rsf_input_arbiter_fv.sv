// Proof harness for one input arbiter with free grants, confirms, xoff and settings.
module rsf_input_arbiter_fv
  import rsf_pkg::*;
(
    input logic              clk_i,
    input logic              rst_ni,
    input rsf_ctrl_t         ctrl_i,
    input rsf_mask_t         mask_i,
    input rsf_queue_counts_t enq_counts_i,
    input logic              credit_valid_i,
    input rsf_queue_counts_t credit_i,
    input rsf_ack_msg_t      gnt_i          [LANES][4],
    input rsf_ack_msg_t      cnf_i          [LANES][4],
    input rsf_xoff_msg_t     xoff_i         [4],
    input logic              mc_head_valid_i[NUM_CLASSES],
    input logic        [7:0] mc_head_oms_i  [NUM_CLASSES],
    input rsf_reg_req_t      reg_req_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: 4,
      cms: 3,
      ib_cells: 64,
      ob_cells: 32
  };
  localparam int unsigned K = CFG.modules;

  // Every run starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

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

  logic plan_valid;
  rsf_plan_t plan;
  rsf_req_msg_t req[LANES][K];
  rsf_ack_msg_t acc[LANES][K];
  rsf_reg_rsp_t unused_rsp;

  rsf_input_arbiter #(
      .CFG(CFG),
      .IM (2)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase),
      .ctrl_i         (ctrl_i),
      .mask_i         (mask_i),
      .enq_counts_i   (enq_counts_i),
      .plan_valid_o   (plan_valid),
      .plan_o         (plan),
      .credit_valid_i (credit_valid_i),
      .credit_i       (credit_i),
      .req_o          (req),
      .gnt_i          (gnt_i),
      .acc_o          (acc),
      .cnf_i          (cnf_i),
      .xoff_i         (xoff_i),
      .mc_head_valid_i(mc_head_valid_i),
      .mc_head_oms_i  (mc_head_oms_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (unused_rsp)
  );

  // ---------------------------------------------------------------- INPUT BUFFER
  // The input buffer credits back only cells of this slot's plan, and a queue never holds more
  // cells than the buffer.
  for (genvar q = 0; q < 2 * K; q++) begin : g_queue
    logic [15:0] queued;
    logic [15:0] planned;
    logic [15:0] credit;

    assign queued  = u_dut.u_input_arbiter_sva.queued_q[q];
    assign planned = u_dut.u_input_arbiter_sva.planned_q[q];
    assign credit  = credit_valid_i ? 16'(credit_i.count[q]) : '0;

    always_comb begin
      if (rst_ni && phase == 2'd3) begin
        assume (credit <= planned);
        assume (32'(queued) + 32'(enq_counts_i.count[q]) + 32'(credit) <= CFG.ib_cells);
      end
    end
  end

endmodule
