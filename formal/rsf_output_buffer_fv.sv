// Proof harness for one output buffer with links, banks and transmit FIFOs cut.
module rsf_output_buffer_fv
  import rsf_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    input rsf_ctrl_t      ctrl_i,
    input rsf_link_beat_t link_i      [7],
    input logic           beat_ready_i[2],
    input rsf_reg_req_t   reg_req_i
);

  // Two ports per module, so two groups of 8 rows, keep the bounded proof within the CI time.
  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: 2,
      cms: 3,
      ib_cells: 64,
      ob_cells: 16
  };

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

  logic [NUM_CLASSES-1:0] xoff;
  logic beat_valid[2];
  logic [BEAT_W-1:0] beat_data[2];
  logic [SIDE_W-1:0] beat_side[2];
  logic beat_last[2];
  rsf_reg_rsp_t reg_rsp;
  logic [MAX_LINKS+3:0] err;

  rsf_output_buffer #(
      .CFG(CFG),
      .OM (1)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase),
      .ctrl_i      (ctrl_i),
      .link_i      (link_i),
      .xoff_o      (xoff),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_data_o (beat_data),
      .beat_side_o (beat_side),
      .beat_last_o (beat_last),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp),
      .err_o       (err)
  );

  // ---------------------------------------------------------------- ROW REUSE
  // The bound is deep enough only if a row comes back to the free list and is written again.
  localparam int unsigned ROWS = CFG.ob_cells / CFG.ports_per_module;

  logic [ROWS-1:0] returned_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q <= '0;
    end else if (u_dut.read_start[0]) begin
      returned_q[u_dut.freed_row[0]] <= 1'b1;
    end
  end

  c_row_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.row_pop[0] && returned_q[u_dut.row_head[0]]);

endmodule
