// Cell-variant fabric top: the fabric core with its cell ports as the line card ports.
module rsf_fabric
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned K = CFG.modules,
    localparam int unsigned N = CFG.ports_per_module,
    localparam int unsigned C = CFG.cms,
    localparam int unsigned P = K * N
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    // Cell ports in
    input  logic [P-1:0][BEAT_W-1:0] s_axis_tdata_i,
    input  logic [P-1:0]             s_axis_tvalid_i,
    input  logic [P-1:0]             s_axis_tlast_i,
    output logic [P-1:0]             s_axis_tready_o,
    // Cell ports out
    output logic [P-1:0][BEAT_W-1:0] m_axis_tdata_o,
    output logic [P-1:0]             m_axis_tvalid_o,
    output logic [P-1:0]             m_axis_tlast_o,
    output logic [P-1:0][       7:0] m_axis_tuser_o,
    input  logic [P-1:0]             m_axis_tready_i,
    // APB4
    input  logic                     psel_i,
    input  logic                     penable_i,
    input  logic                     pwrite_i,
    input  logic [ 23:0]             paddr_i,
    input  logic [ 31:0]             pwdata_i,
    input  logic [  3:0]             pstrb_i,
    input  logic [  2:0]             pprot_i,
    output logic [ 31:0]             prdata_o,
    output logic                     pready_o,
    output logic                     pslverr_o,
    output logic                     irq_o
);

  localparam int unsigned OB_ADDR_W = $clog2(CFG.ob_cells);

  // ---------------------------------------------------------------- CORE
  logic rst_n;
  logic [1:0] unused_phase;
  rsf_ctrl_t unused_ctrl;
  logic [K-1:0] unused_im_reset;
  logic [P-1:0] unused_tready_base;  // ready split, for the packet variant's segmenters
  logic [P-1:0] unused_tready_bypass;
  logic [P-1:0] unused_take;
  logic unused_desc_valid[P];  // packet streams, unused in the cell variant
  rsf_pkt_desc_t unused_desc[P];
  logic unused_read_ready[P];
  logic unused_release_ready[P];
  logic unused_beat_valid[P];
  logic [BEAT_W-1:0] unused_beat_data[P];
  logic [SIDE_W-1:0] unused_beat_side[P];
  logic unused_beat_last[P];
  logic idle_stream[P];
  logic [OB_ADDR_W-1:0] idle_addr[P];

  for (genvar port = 0; port < P; port++) begin : g_idle
    assign idle_stream[port] = 1'b0;
    assign idle_addr[port]   = '0;
  end

  rsf_fabric_core #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .PACKET   (1'b0)
  ) u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rst_no              (rst_n),
      .phase_o             (unused_phase),
      .ctrl_o              (unused_ctrl),
      .im_reset_o          (unused_im_reset),
      .cell_tdata_i        (s_axis_tdata_i),
      .cell_tvalid_i       (s_axis_tvalid_i),
      .cell_tlast_i        (s_axis_tlast_i),
      .cell_tready_o       (s_axis_tready_o),
      .cell_tready_base_o  (unused_tready_base),
      .cell_tready_bypass_o(unused_tready_bypass),
      .cell_take_o         (unused_take),
      .m_axis_tdata_o      (m_axis_tdata_o),
      .m_axis_tvalid_o     (m_axis_tvalid_o),
      .m_axis_tlast_o      (m_axis_tlast_o),
      .m_axis_tuser_o      (m_axis_tuser_o),
      .m_axis_tready_i     (m_axis_tready_i),
      .desc_valid_o        (unused_desc_valid),
      .desc_ready_i        (idle_stream),
      .desc_o              (unused_desc),
      .read_valid_i        (idle_stream),
      .read_ready_o        (unused_read_ready),
      .read_addr_i         (idle_addr),
      .release_valid_i     (idle_stream),
      .release_ready_o     (unused_release_ready),
      .release_addr_i      (idle_addr),
      .beat_valid_o        (unused_beat_valid),
      .beat_ready_i        (idle_stream),
      .beat_data_o         (unused_beat_data),
      .beat_side_o         (unused_beat_side),
      .beat_last_o         (unused_beat_last),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (prdata_o),
      .pready_o            (pready_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (K <= MAX_MODULES && N <= MAX_PORTS_PER_MODULE && C <= MAX_CMS);
    assert (K + C <= MAX_LINKS);
  end

  // A port takes nothing and offers nothing while the logic behind it is held in reset. The
  // check samples the internal reset on the clock, which Verilator reports as mixed use. A reset
  // that is low from time 0 has no falling edge, so the flops keep their power-up values until
  // the first rising edge, and the check starts after it.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i) begin
    checks_on <= 1'b1;
  end

  // verilator lint_off SYNCASYNCNET
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
      checks_on && !rst_n |-> s_axis_tready_o == '0 && m_axis_tvalid_o == '0 && !pready_o);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
