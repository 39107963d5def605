// Proof harness for one output arbiter with every input left free.
module rsf_output_arbiter_fv
  import rsf_pkg::*;
(
    input logic         clk_i,
    input logic         rst_ni,
    input rsf_ctrl_t    ctrl_i,
    input rsf_mask_t    mask_i,
    input rsf_req_msg_t req_i  [LANES][4],
    input rsf_ack_msg_t acc_i  [LANES][4],
    input logic         xoff_i [NUM_CLASSES],
    input rsf_reg_req_t reg_req_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: 4,
      cms: 3,
      ib_cells: 64,
      ob_cells: 32
  };

  // Every run starts in reset. Requests, accepts, settings, masks and xoff are free in every
  // cycle, parity errors included.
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

  rsf_ack_msg_t gnt[LANES][4];
  rsf_ack_msg_t cnf[LANES][4];
  rsf_reg_rsp_t unused_rsp;

  rsf_output_arbiter #(
      .CFG(CFG)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .om_index_i(MOD_W'(1)),
      .phase_i  (phase),
      .ctrl_i   (ctrl_i),
      .mask_i   (mask_i),
      .req_i    (req_i),
      .gnt_o    (gnt),
      .acc_i    (acc_i),
      .cnf_o    (cnf),
      .xoff_i   (xoff_i),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(unused_rsp)
  );

endmodule
