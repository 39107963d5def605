// Output module: output buffer, output arbiter and the egress ports of one OM.
module rsf_output_module
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    parameter bit PACKET = 1'b0,  // reassembly outside, no egress ports
    localparam int unsigned K = CFG.modules,
    localparam int unsigned L = CFG.modules + CFG.cms,
    localparam int unsigned N = CFG.ports_per_module,
    localparam int unsigned ERR_W = MAX_LINKS + 4,
    localparam int unsigned ADDR_W = $clog2(CFG.ob_cells)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // The fabric reset, which the egress line stages keep through the OM's own reset
    input  logic                              keep_rst_ni,
    input  logic            [      MOD_W-1:0] om_index_i,
    input  rsf_ram_inject_t                   ram_inject_i,
    input  logic            [            1:0] phase_i,
    input  logic            [     SLOT_W-1:0] slot_i,
    input  rsf_ctrl_t                         ctrl_i,
    input  rsf_mask_t                         mask_i,
    input  rsf_link_beat_t                    link_i         [    L],
    input  rsf_req_msg_t                      req_i          [LANES][K],
    output rsf_ack_msg_t                      gnt_o          [LANES][K],
    input  rsf_ack_msg_t                      acc_i          [LANES][K],
    output rsf_ack_msg_t                      cnf_o          [LANES][K],
    output logic            [NUM_CLASSES-1:0] xoff_o,
    output logic            [     BEAT_W-1:0] m_axis_tdata_o [    N],
    output logic                              m_axis_tvalid_o[    N],
    output logic                              m_axis_tlast_o [    N],
    output logic            [            7:0] m_axis_tuser_o [    N],
    input  logic                              m_axis_tready_i[    N],
    output logic                              desc_valid_o   [    N],
    input  logic                              desc_ready_i   [    N],
    output rsf_pkt_desc_t                     desc_o         [    N],
    input  logic                              read_valid_i   [    N],
    output logic                              read_ready_o   [    N],
    input  logic            [     ADDR_W-1:0] read_addr_i    [    N],
    input  logic                              release_valid_i[    N],
    output logic                              release_ready_o[    N],
    input  logic            [     ADDR_W-1:0] release_addr_i [    N],
    output logic                              beat_valid_o   [    N],
    input  logic                              beat_ready_i   [    N],
    output logic            [     BEAT_W-1:0] beat_data_o    [    N],
    output logic            [     SIDE_W-1:0] beat_side_o    [    N],
    output logic                              beat_last_o    [    N],
    input  reg_req_t                          reg_req_i,
    output reg_rsp_t                          reg_rsp_o,
    output logic            [      ERR_W-1:0] err_o,
    output logic                              drained_o
);

  localparam int unsigned PORT_IW = $clog2(N);
  localparam logic [3:0] UNIT_BUFFER = 4'd0;
  localparam logic [3:0] UNIT_ARBITER = 4'd1;
  localparam logic [3:0] UNIT_EGRESS = 4'd3;
  localparam int unsigned ERR_MESSAGE = MAX_LINKS + 3;
  localparam int unsigned MSG_KINDS = 5;

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_BUFFER,
    TARGET_ARBITER,
    TARGET_EGRESS
  } target_e;

  // ---------------------------------------------------------------- REGISTER DECODE
  // Every unit sees its own offsets with the unit and port bits cleared.
  target_e target;
  target_e target_q;
  logic [PORT_IW-1:0] port_q;
  reg_req_t buffer_req;
  reg_req_t arbiter_req;
  reg_req_t egress_req[N];
  reg_rsp_t buffer_rsp;
  reg_rsp_t arbiter_rsp;
  reg_rsp_t egress_rsp[N];
  logic unused_slot;

  assign unused_slot = ^slot_i;

  always_comb begin
    target = TARGET_NONE;
    unique case (reg_req_i.addr[15:12])
      UNIT_BUFFER: target = TARGET_BUFFER;
      UNIT_ARBITER: target = TARGET_ARBITER;
      UNIT_EGRESS: begin
        if (!PACKET && reg_req_i.addr[11] == 1'b0 && 32'(reg_req_i.addr[10:8]) < N) begin
          target = TARGET_EGRESS;
        end
      end
      default: target = TARGET_NONE;
    endcase

    buffer_req = reg_req_i;
    buffer_req.valid = reg_req_i.valid && target == TARGET_BUFFER;
    buffer_req.addr = {4'b0, reg_req_i.addr[11:0]};
    arbiter_req = reg_req_i;
    arbiter_req.valid = reg_req_i.valid && target == TARGET_ARBITER;
    arbiter_req.addr = {4'b0, reg_req_i.addr[11:0]};
    for (int p = 0; p < N; p++) begin
      egress_req[p] = reg_req_i;
      egress_req[p].valid = reg_req_i.valid && target == TARGET_EGRESS
          && 32'(reg_req_i.addr[10:8]) == p;
      egress_req[p].addr = {8'b0, reg_req_i.addr[7:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= TARGET_NONE;
      port_q   <= '0;
    end else begin
      target_q <= target;
      port_q   <= reg_req_i.addr[8+:PORT_IW];
    end
  end

  // ---------------------------------------------------------------- RESPONSE
  logic unmapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unmapped_q <= 1'b0;
    end else begin
      unmapped_q <= reg_req_i.valid && target == TARGET_NONE;
    end
  end

  always_comb begin
    reg_rsp_o = buffer_rsp;
    unique case (target_q)
      TARGET_ARBITER: reg_rsp_o = arbiter_rsp;
      TARGET_EGRESS: reg_rsp_o = egress_rsp[port_q];
      TARGET_NONE: begin
        reg_rsp_o.ready = unmapped_q;
        reg_rsp_o.error = unmapped_q;
        reg_rsp_o.rdata = '0;
      end
      default: reg_rsp_o = buffer_rsp;
    endcase
  end

  // ---------------------------------------------------------------- OUTPUT BUFFER
  logic beat_valid[N];
  logic beat_ready[N];
  logic [BEAT_W-1:0] beat_data[N];
  logic [SIDE_W-1:0] beat_side[N];
  logic beat_last[N];
  logic [NUM_CLASSES-1:0] xoff;
  logic arbiter_xoff[NUM_CLASSES];
  logic buffer_drained;
  logic [ERR_W-1:0] buffer_err;

  rsf_output_buffer #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .PACKET   (PACKET)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .om_index_i     (om_index_i),
      .ram_inject_i   (ram_inject_i),
      .phase_i        (phase_i),
      .ctrl_i         (ctrl_i),
      .link_i         (link_i),
      .xoff_o         (xoff),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready),
      .beat_data_o    (beat_data),
      .beat_side_o    (beat_side),
      .beat_last_o    (beat_last),
      .desc_valid_o   (desc_valid_o),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (desc_o),
      .read_valid_i   (read_valid_i),
      .read_ready_o   (read_ready_o),
      .read_addr_i    (read_addr_i),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready_o),
      .release_addr_i (release_addr_i),
      .reg_req_i      (buffer_req),
      .reg_rsp_o      (buffer_rsp),
      .err_o          (buffer_err),
      .drained_o      (buffer_drained)
  );

  assign xoff_o = xoff;

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_xoff
    assign arbiter_xoff[c] = xoff[c];
  end

  // ---------------------------------------------------------------- OUTPUT ARBITER
  logic [MSG_KINDS-1:0] arbiter_parity_error;  // by message kind, request in bit 0
  rsf_output_arbiter #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_arbiter (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .om_index_i    (om_index_i),
      .phase_i       (phase_i),
      .ctrl_i        (ctrl_i),
      .mask_i        (mask_i),
      .req_i         (req_i),
      .gnt_o         (gnt_o),
      .acc_i         (acc_i),
      .cnf_o         (cnf_o),
      .xoff_i        (arbiter_xoff),
      .reg_req_i     (arbiter_req),
      .reg_rsp_o     (arbiter_rsp),
      .parity_error_o(arbiter_parity_error)
  );

  // A request or accept that failed parity at the arbiter is the OM's message event.
  always_comb begin
    err_o = buffer_err;
    err_o[ERR_MESSAGE] = |arbiter_parity_error;
  end

  // ---------------------------------------------------------------- EGRESS PORTS
  logic [N-1:0] egress_idle;

  if (PACKET) begin : g_packet
    logic unused_egress;

    // The beats go to the reassembly units of the top, which keep their own state.
    always_comb begin
      unused_egress = 1'b0;
      for (int p = 0; p < N; p++) begin
        beat_valid_o[p]    = beat_valid[p];
        beat_ready[p]      = beat_ready_i[p];
        beat_data_o[p]     = beat_data[p];
        beat_side_o[p]     = beat_side[p];
        beat_last_o[p]     = beat_last[p];
        m_axis_tdata_o[p]  = '0;
        m_axis_tvalid_o[p] = 1'b0;
        m_axis_tlast_o[p]  = 1'b0;
        m_axis_tuser_o[p]  = '0;
        egress_rsp[p]      = '0;
        unused_egress ^= m_axis_tready_i[p] ^ egress_req[p].valid;
      end
      unused_egress ^= keep_rst_ni;
    end

    assign egress_idle = '1;
  end else begin : g_cell
    logic unused_streams;

    always_comb begin
      unused_streams = 1'b0;
      for (int p = 0; p < N; p++) begin
        beat_valid_o[p] = 1'b0;
        beat_data_o[p]  = '0;
        beat_side_o[p]  = '0;
        beat_last_o[p]  = 1'b0;
        unused_streams ^= beat_ready_i[p];
      end
    end

    for (genvar p = 0; p < N; p++) begin : g_egress
      logic unused_stalled;

      rsf_egress_port #(
          .CFG      (CFG),
          .reg_req_t(reg_req_t),
          .reg_rsp_t(reg_rsp_t)
      ) u_egress (
          .clk_i          (clk_i),
          .rst_ni         (rst_ni),
          .keep_rst_ni    (keep_rst_ni),
          .port_index_i   (PORT_W'(om_index_i) * PORT_W'(N) + PORT_W'(p)),
          .phase_i        (phase_i),
          .ctrl_i         (ctrl_i),
          .beat_valid_i   (beat_valid[p]),
          .beat_ready_o   (beat_ready[p]),
          .beat_data_i    (beat_data[p]),
          .beat_side_i    (beat_side[p]),
          .beat_last_i    (beat_last[p]),
          .m_axis_tdata_o (m_axis_tdata_o[p]),
          .m_axis_tvalid_o(m_axis_tvalid_o[p]),
          .m_axis_tlast_o (m_axis_tlast_o[p]),
          .m_axis_tuser_o (m_axis_tuser_o[p]),
          .m_axis_tready_i(m_axis_tready_i[p]),
          .stalled_o      (unused_stalled),
          .idle_o         (egress_idle[p]),
          .reg_req_i      (egress_req[p]),
          .reg_rsp_o      (egress_rsp[p])
      );
    end
  end

  // A frozen buffer counts as drained, because it will not move again.
  assign drained_o = buffer_drained && egress_idle == '1;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [N+1:0] unit_valid;

  always_comb begin
    unit_valid = {buffer_req.valid, arbiter_req.valid, N'(0)};
    for (int p = 0; p < N; p++) unit_valid[p] = egress_req[p].valid;
  end

  a_one_target :
  assert property ($onehot0(unit_valid));
  a_response_timing :
  assert property (reg_req_i.valid |=> reg_rsp_o.ready);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
