// Packet-variant fabric top at the layout size, for lint, elaboration and the packet suite.
module rsf_fabric_pkt_layout
  import rsf_pkg::*;
#(
    localparam rsf_cfg_t    CFG = RSF_CFG_LAYOUT,
    localparam int unsigned P   = CFG.modules * CFG.ports_per_module
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic [P-1:0][     PKT_BEAT_W-1:0] s_axis_tdata_i,
    input  logic [P-1:0][     PKT_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [P-1:0]                      s_axis_tvalid_i,
    input  logic [P-1:0]                      s_axis_tlast_i,
    input  logic [P-1:0][        GROUP_W-1:0] s_axis_tdest_i,
    input  logic [P-1:0][ PKT_TUSER_IN_W-1:0] s_axis_tuser_i,
    output logic [P-1:0]                      s_axis_tready_o,
    output logic [P-1:0][     PKT_BEAT_W-1:0] m_axis_tdata_o,
    output logic [P-1:0][     PKT_KEEP_W-1:0] m_axis_tkeep_o,
    output logic [P-1:0]                      m_axis_tvalid_o,
    output logic [P-1:0]                      m_axis_tlast_o,
    output logic [P-1:0][PKT_TUSER_OUT_W-1:0] m_axis_tuser_o,
    input  logic [P-1:0]                      m_axis_tready_i,
    input  logic                              psel_i,
    input  logic                              penable_i,
    input  logic                              pwrite_i,
    input  logic [ 23:0]                      paddr_i,
    input  logic [ 31:0]                      pwdata_i,
    input  logic [  3:0]                      pstrb_i,
    input  logic [  2:0]                      pprot_i,
    output logic [ 31:0]                      prdata_o,
    output logic                              pready_o,
    output logic                              pslverr_o,
    output logic                              irq_o
);

  rsf_fabric_pkt #(
      .CFG(CFG)
  ) u_fabric (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .s_axis_tdata_i (s_axis_tdata_i),
      .s_axis_tkeep_i (s_axis_tkeep_i),
      .s_axis_tvalid_i(s_axis_tvalid_i),
      .s_axis_tlast_i (s_axis_tlast_i),
      .s_axis_tdest_i (s_axis_tdest_i),
      .s_axis_tuser_i (s_axis_tuser_i),
      .s_axis_tready_o(s_axis_tready_o),
      .m_axis_tdata_o (m_axis_tdata_o),
      .m_axis_tkeep_o (m_axis_tkeep_o),
      .m_axis_tvalid_o(m_axis_tvalid_o),
      .m_axis_tlast_o (m_axis_tlast_o),
      .m_axis_tuser_o (m_axis_tuser_o),
      .m_axis_tready_i(m_axis_tready_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o)
  );

endmodule
