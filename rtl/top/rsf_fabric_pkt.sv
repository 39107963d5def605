// Packet-variant fabric top: the fabric core behind a segmenter and a reassembly unit per port.
module rsf_fabric_pkt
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
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Packet ports in
    input  logic [P-1:0][     PKT_BEAT_W-1:0] s_axis_tdata_i,
    input  logic [P-1:0][     PKT_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic [P-1:0]                      s_axis_tvalid_i,
    input  logic [P-1:0]                      s_axis_tlast_i,
    input  logic [P-1:0][        GROUP_W-1:0] s_axis_tdest_i,
    input  logic [P-1:0][ PKT_TUSER_IN_W-1:0] s_axis_tuser_i,
    output logic [P-1:0]                      s_axis_tready_o,
    // Packet ports out
    output logic [P-1:0][     PKT_BEAT_W-1:0] m_axis_tdata_o,
    output logic [P-1:0][     PKT_KEEP_W-1:0] m_axis_tkeep_o,
    output logic [P-1:0]                      m_axis_tvalid_o,
    output logic [P-1:0]                      m_axis_tlast_o,
    output logic [P-1:0][PKT_TUSER_OUT_W-1:0] m_axis_tuser_o,
    input  logic [P-1:0]                      m_axis_tready_i,
    // APB4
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

  localparam int unsigned OB_ADDR_W = $clog2(CFG.ob_cells);

  logic rst_n;
  logic [1:0] phase;
  rsf_ctrl_t ctrl;

  // ---------------------------------------------------------------- PACKET REGISTERS
  // Area 8 goes to the packet units, every other area to the register block.
  localparam logic [3:0] AREA_PACKET = 4'd8;

  logic packet_area;
  logic [31:0] regs_prdata;
  logic regs_pready;
  logic regs_pslverr;
  logic [31:0] packet_prdata;
  logic packet_pready;
  logic packet_pslverr;
  reg_req_t seg_req[P];
  reg_rsp_t seg_rsp[P];
  reg_req_t reasm_req[P];
  reg_rsp_t reasm_rsp[P];

  logic packet_answered_q;  // the packet area gave the last response
  logic packet_answer;

  assign packet_area = paddr_i[23:20] == AREA_PACKET;

  // Both sides hold their read data between responses, so the side that answered last keeps
  // driving the bus until the next response.
  assign packet_answer = packet_pready || (packet_answered_q && !regs_pready);
  assign prdata_o = packet_answer ? packet_prdata : regs_prdata;
  assign pready_o = packet_pready || regs_pready;
  assign pslverr_o = packet_answer ? packet_pslverr : regs_pslverr;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      packet_answered_q <= 1'b0;
    end else if (pready_o) begin
      packet_answered_q <= packet_pready;
    end
  end

  rsf_pkt_reg_area #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_packet_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .psel_i     (psel_i && packet_area),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .prdata_o   (packet_prdata),
      .pready_o   (packet_pready),
      .pslverr_o  (packet_pslverr),
      .seg_req_o  (seg_req),
      .seg_rsp_i  (seg_rsp),
      .reasm_req_o(reasm_req),
      .reasm_rsp_i(reasm_rsp)
  );

  // ---------------------------------------------------------------- SEGMENTERS
  logic [K-1:0] im_reset;
  logic [P-1:0][BEAT_W-1:0] cell_tdata;
  logic [P-1:0] cell_tvalid;
  logic [P-1:0] cell_tlast;
  logic [P-1:0] cell_tready;  // read by the assertions only
  logic [P-1:0] cell_tready_base;
  logic [P-1:0] cell_tready_bypass;
  logic [P-1:0] cell_take;

  for (genvar port = 0; port < P; port++) begin : g_in
    rsf_pkt_segmenter #(
        .CFG      (CFG),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t)
    ) u_segmenter (
        .clk_i               (clk_i),
        .rst_ni              (rst_n),
        .s_axis_tdata_i      (s_axis_tdata_i[port]),
        .s_axis_tkeep_i      (s_axis_tkeep_i[port]),
        .s_axis_tvalid_i     (s_axis_tvalid_i[port]),
        .s_axis_tlast_i      (s_axis_tlast_i[port]),
        .s_axis_tdest_i      (s_axis_tdest_i[port]),
        .s_axis_tuser_i      (s_axis_tuser_i[port]),
        .s_axis_tready_o     (s_axis_tready_o[port]),
        .cell_tdata_o        (cell_tdata[port]),
        .cell_tvalid_o       (cell_tvalid[port]),
        .cell_tlast_o        (cell_tlast[port]),
        .cell_tready_base_i  (cell_tready_base[port]),
        .cell_tready_bypass_i(cell_tready_bypass[port]),
        .cell_take_i         (cell_take[port]),
        .im_reset_i          (im_reset[port/N]),
        .reg_req_i           (seg_req[port]),
        .reg_rsp_o           (seg_rsp[port])
    );
  end

  // ---------------------------------------------------------------- CORE
  logic [P-1:0][BEAT_W-1:0] unused_tdata;
  logic [P-1:0] unused_tvalid;
  logic [P-1:0] unused_tlast;
  logic [P-1:0][7:0] unused_tuser;
  logic desc_valid[P];
  logic desc_ready[P];
  rsf_pkt_desc_t desc[P];
  logic read_valid[P];
  logic read_ready[P];
  logic [OB_ADDR_W-1:0] read_addr[P];
  logic release_valid[P];
  logic release_ready[P];
  logic [OB_ADDR_W-1:0] release_addr[P];
  logic beat_valid[P];
  logic beat_ready[P];
  logic [BEAT_W-1:0] beat_data[P];
  logic [SIDE_W-1:0] beat_side[P];
  logic beat_last[P];

  rsf_fabric_core #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .PACKET   (1'b1)
  ) u_core (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rst_no              (rst_n),
      .phase_o             (phase),
      .ctrl_o              (ctrl),
      .im_reset_o          (im_reset),
      .cell_tdata_i        (cell_tdata),
      .cell_tvalid_i       (cell_tvalid),
      .cell_tlast_i        (cell_tlast),
      .cell_tready_o       (cell_tready),
      .cell_tready_base_o  (cell_tready_base),
      .cell_tready_bypass_o(cell_tready_bypass),
      .cell_take_o         (cell_take),
      .m_axis_tdata_o      (unused_tdata),
      .m_axis_tvalid_o     (unused_tvalid),
      .m_axis_tlast_o      (unused_tlast),
      .m_axis_tuser_o      (unused_tuser),
      .m_axis_tready_i     ('0),
      .desc_valid_o        (desc_valid),
      .desc_ready_i        (desc_ready),
      .desc_o              (desc),
      .read_valid_i        (read_valid),
      .read_ready_o        (read_ready),
      .read_addr_i         (read_addr),
      .release_valid_i     (release_valid),
      .release_ready_o     (release_ready),
      .release_addr_i      (release_addr),
      .beat_valid_o        (beat_valid),
      .beat_ready_i        (beat_ready),
      .beat_data_o         (beat_data),
      .beat_side_o         (beat_side),
      .beat_last_o         (beat_last),
      .psel_i              (psel_i && !packet_area),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .prdata_o            (regs_prdata),
      .pready_o            (regs_pready),
      .pslverr_o           (regs_pslverr),
      .irq_o               (irq_o)
  );

  // ---------------------------------------------------------------- REASSEMBLY
  for (genvar port = 0; port < P; port++) begin : g_out
    logic [CELL_ADDR_W-1:0] reasm_read_addr;
    logic [CELL_ADDR_W-1:0] reasm_release_addr;
    logic unused_stalled;
    logic unused_port;

    assign read_addr[port] = reasm_read_addr[OB_ADDR_W-1:0];
    assign release_addr[port] = reasm_release_addr[OB_ADDR_W-1:0];
    assign unused_port = ^{unused_tdata[port], unused_tvalid[port], unused_tlast[port],
        unused_tuser[port], reasm_read_addr, reasm_release_addr, unused_stalled};

    rsf_pkt_reassembly #(
        .CFG      (CFG),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t)
    ) u_reassembly (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .port_index_i   (PORT_W'(port)),
        .phase_i        (phase),
        .ctrl_i         (ctrl),
        .desc_valid_i   (desc_valid[port]),
        .desc_ready_o   (desc_ready[port]),
        .desc_i         (desc[port]),
        .read_valid_o   (read_valid[port]),
        .read_ready_i   (read_ready[port]),
        .read_addr_o    (reasm_read_addr),
        .release_valid_o(release_valid[port]),
        .release_ready_i(release_ready[port]),
        .release_addr_o (reasm_release_addr),
        .beat_valid_i   (beat_valid[port]),
        .beat_ready_o   (beat_ready[port]),
        .beat_data_i    (beat_data[port]),
        .beat_side_i    (beat_side[port]),
        .beat_last_i    (beat_last[port]),
        .m_axis_tdata_o (m_axis_tdata_o[port]),
        .m_axis_tkeep_o (m_axis_tkeep_o[port]),
        .m_axis_tvalid_o(m_axis_tvalid_o[port]),
        .m_axis_tlast_o (m_axis_tlast_o[port]),
        .m_axis_tuser_o (m_axis_tuser_o[port]),
        .m_axis_tready_i(m_axis_tready_i[port]),
        .stalled_o      (unused_stalled),
        .reg_req_i      (reasm_req[port]),
        .reg_rsp_o      (reasm_rsp[port])
    );
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  initial begin
    assert (K <= MAX_MODULES && N <= MAX_PORTS_PER_MODULE && C <= MAX_CMS);
    assert (K + C <= MAX_LINKS);
  end

  // A port takes nothing and offers nothing while the top is held in reset. The packet units run
  // on the top reset, so a module restart alone does not quiet the ports. The check samples the
  // internal reset on the clock, which Verilator reports as mixed use. A reset that is low from
  // time 0 has no falling edge, so the flops keep their power-up values until the first rising
  // edge, and the check starts after it.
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

  // The segmenters rebuild the ready of their ingress ports from its parts
  for (genvar port = 0; port < P; port++) begin : g_ready_check
    a_segmenter_ready :
    assert property (@(posedge clk_i) checks_on |-> g_in[port].u_segmenter.cell_tready
        == cell_tready[port]);
  end

  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_n) !(packet_pready && regs_pready));

  a_prdata_held :
  assert property (@(posedge clk_i) disable iff (!rst_n) $changed(prdata_o) |-> pready_o);
`endif

endmodule
