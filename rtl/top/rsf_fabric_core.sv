// Fabric core of both variants: modules, central stage, links, control network and registers.
module rsf_fabric_core
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    parameter bit PACKET = 1'b0,  // packet units outside, buffers in packet mode
    localparam int unsigned K = CFG.modules,
    localparam int unsigned N = CFG.ports_per_module,
    localparam int unsigned C = CFG.cms,
    localparam int unsigned P = K * N,
    localparam int unsigned OB_ADDR_W = $clog2(CFG.ob_cells)
) (
    input logic clk_i,
    input logic rst_ni,
    output logic rst_no,  // synchronized top reset
    output logic [1:0] phase_o,
    output rsf_ctrl_t ctrl_o,
    output logic [K-1:0] im_reset_o,  // IM held in its own reset
    // Cells in
    input logic [P-1:0][BEAT_W-1:0] cell_tdata_i,
    input logic [P-1:0] cell_tvalid_i,
    input logic [P-1:0] cell_tlast_i,
    output logic [P-1:0] cell_tready_o,
    output logic [P-1:0] cell_tready_base_o,  // cell_tready_o without the take term
    output logic [P-1:0] cell_tready_bypass_o,  // cell_tready_o if the head is taken
    output logic [P-1:0] cell_take_o,  // input buffer takes the head cell
    // Cells out
    output logic [P-1:0][BEAT_W-1:0] m_axis_tdata_o,
    output logic [P-1:0] m_axis_tvalid_o,
    output logic [P-1:0] m_axis_tlast_o,
    output logic [P-1:0][7:0] m_axis_tuser_o,
    input logic [P-1:0] m_axis_tready_i,
    // Packet streams out
    output logic desc_valid_o[P],
    input logic desc_ready_i[P],
    output rsf_pkt_desc_t desc_o[P],
    input logic read_valid_i[P],
    output logic read_ready_o[P],
    input logic [OB_ADDR_W-1:0] read_addr_i[P],
    input logic release_valid_i[P],
    output logic release_ready_o[P],
    input logic [OB_ADDR_W-1:0] release_addr_i[P],
    output logic beat_valid_o[P],
    input logic beat_ready_i[P],
    output logic [BEAT_W-1:0] beat_data_o[P],
    output logic [SIDE_W-1:0] beat_side_o[P],
    output logic beat_last_o[P],
    // APB4
    input logic psel_i,
    input logic penable_i,
    input logic pwrite_i,
    input logic [23:0] paddr_i,
    input logic [31:0] pwdata_i,
    input logic [3:0] pstrb_i,
    input logic [2:0] pprot_i,
    output logic [31:0] prdata_o,
    output logic pready_o,
    output logic pslverr_o,
    output logic irq_o
);

  localparam int unsigned ERR_W = MAX_LINKS + 4;  // fault manager event vector
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned CM_ERR_W = 2 * K + 1;

  // ---------------------------------------------------------------- RESET AND SLOT
  logic rst_n;
  logic [1:0] phase;
  logic [SLOT_W-1:0] slot;

  rsf_reset_sync u_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  rsf_slot_timer #(
      .CFG(CFG)
  ) u_slot_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .phase_o(phase),
      .slot_o (slot)
  );

  assign rst_no  = rst_n;
  assign phase_o = phase;

  // ---------------------------------------------------------------- REGISTERS AND FAULTS
  rsf_ctrl_t ctrl;
  rsf_mask_t mask;
  rsf_mask_t mask_next;
  logic [IRQ_W-1:0] irq_cause;

  reg_req_t fm_req;
  reg_rsp_t fm_rsp;
  reg_req_t cn_req;
  reg_rsp_t cn_rsp;
  reg_req_t im_req[K];
  reg_rsp_t im_rsp[K];
  reg_req_t om_req[K];
  reg_rsp_t om_rsp[K];
  reg_req_t cm_req[C];
  reg_rsp_t cm_rsp[C];
  reg_req_t mc_req;
  reg_rsp_t mc_rsp[K];
  reg_req_t inj_req;
  reg_rsp_t inj_rsp;
  logic [C-1:0] cm_run;
  logic [K-1:0] im_run;

  assign im_reset_o = ~im_run;
  logic [K-1:0] im_active;
  logic [K-1:0] im_active_next;
  logic [K-1:0] om_run;
  logic [K-1:0] om_drained;
  logic [EPOCH_W-1:0] im_epoch[K];

  logic [ERR_W-1:0] im_err[K];
  logic [ERR_W-1:0] om_err[K];
  logic [ERR_W-1:0] cm_err[C];

  rsf_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .IRQ_W    (IRQ_W)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .phase_i    (phase),
      .slot_i     (slot),
      .psel_i     (psel_i),
      .penable_i  (penable_i),
      .pwrite_i   (pwrite_i),
      .paddr_i    (paddr_i),
      .pwdata_i   (pwdata_i),
      .pstrb_i    (pstrb_i),
      .pprot_i    (pprot_i),
      .prdata_o   (prdata_o),
      .pready_o   (pready_o),
      .pslverr_o  (pslverr_o),
      .ctrl_o     (ctrl),
      .irq_cause_i(irq_cause),
      .irq_o      (irq_o),
      .fm_req_o   (fm_req),
      .fm_rsp_i   (fm_rsp),
      .cn_req_o   (cn_req),
      .cn_rsp_i   (cn_rsp),
      .im_req_o   (im_req),
      .im_rsp_i   (im_rsp),
      .om_req_o   (om_req),
      .om_rsp_i   (om_rsp),
      .cm_req_o   (cm_req),
      .cm_rsp_i   (cm_rsp),
      .mc_req_o   (mc_req),
      .mc_rsp_i   (mc_rsp),
      .inj_req_o  (inj_req),
      .inj_rsp_i  (inj_rsp)
  );

  assign ctrl_o = ctrl;

  rsf_fault_manager #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_fault_manager (
      .clk_i           (clk_i),
      .rst_ni          (rst_n),
      .phase_i         (phase),
      .slot_i          (slot),
      .im_err_i        (im_err),
      .om_err_i        (om_err),
      .cm_err_i        (cm_err),
      .om_drained_i    (om_drained),
      .mask_o          (mask),
      .im_active_o     (im_active),
      .mask_next_o     (mask_next),
      .im_active_next_o(im_active_next),
      .cm_rst_no       (cm_run),
      .im_rst_no       (im_run),
      .om_rst_no       (om_run),
      .epoch_o         (im_epoch),
      .irq_o           (irq_cause),
      .reg_req_i       (fm_req),
      .reg_rsp_o       (fm_rsp)
  );

  // ---------------------------------------------------------------- ERROR INJECTION
  logic inj_link_hit;
  logic [1:0] inj_link_kind;
  logic [MOD_W-1:0] inj_link_a;
  logic [MOD_W-1:0] inj_link_b;
  logic [1:0] inj_link_bit;
  logic inj_setup_hit;
  logic [MOD_W-1:0] inj_setup_im;
  logic [CM_W-1:0] inj_setup_cm;
  logic [C-1:0] inj_cm_fail;
  logic [C-1:0] inj_cm_silent;
  rsf_msg_inject_t msg_inject;
  rsf_ram_inject_t im_ram_inject[K];
  rsf_ram_inject_t om_ram_inject[K];

  localparam logic [1:0] INJ_LINK_DIRECT = 2'd0;
  localparam logic [1:0] INJ_LINK_CM_IN = 2'd1;
  localparam logic [1:0] INJ_LINK_CM_OUT = 2'd2;

  rsf_fault_inject #(
      .CFG         (CFG),
      .msg_inject_t(rsf_msg_inject_t),
      .reg_req_t   (reg_req_t),
      .reg_rsp_t   (reg_rsp_t)
  ) u_fault_inject (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .link_hit_o  (inj_link_hit),
      .link_kind_o (inj_link_kind),
      .link_a_o    (inj_link_a),
      .link_b_o    (inj_link_b),
      .link_bit_o  (inj_link_bit),
      .setup_hit_o (inj_setup_hit),
      .setup_im_o  (inj_setup_im),
      .setup_cm_o  (inj_setup_cm),
      .cm_fail_o   (inj_cm_fail),
      .cm_silent_o (inj_cm_silent),
      .msg_inject_o(msg_inject),
      .im_ram_o    (im_ram_inject),
      .om_ram_o    (om_ram_inject),
      .reg_req_i   (inj_req),
      .reg_rsp_o   (inj_rsp)
  );

  // ---------------------------------------------------------------- CONTROL NETWORK
  rsf_req_msg_t im_req_msg[K][LANES][K];  // [im][lane][om]
  rsf_req_msg_t om_req_msg[K][LANES][K];  // [om][lane][im]
  rsf_ack_msg_t om_gnt_msg[K][LANES][K];
  rsf_ack_msg_t im_gnt_msg[K][LANES][K];
  rsf_ack_msg_t im_acc_msg[K][LANES][K];
  rsf_ack_msg_t om_acc_msg[K][LANES][K];
  rsf_ack_msg_t om_cnf_msg[K][LANES][K];
  rsf_ack_msg_t im_cnf_msg[K][LANES][K];
  logic [NUM_CLASSES-1:0] om_xoff[K];
  rsf_xoff_msg_t im_xoff[K][K];  // [im][om]

  rsf_control_network #(
      .CFG      (CFG),
      .inject_t (rsf_msg_inject_t),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_control_network (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .im_req_i (im_req_msg),
      .om_req_o (om_req_msg),
      .om_gnt_i (om_gnt_msg),
      .im_gnt_o (im_gnt_msg),
      .im_acc_i (im_acc_msg),
      .om_acc_o (om_acc_msg),
      .om_cnf_i (om_cnf_msg),
      .im_cnf_o (im_cnf_msg),
      .om_xoff_i(om_xoff),
      .im_xoff_o(im_xoff),
      .inject_i (msg_inject),
      .reg_req_i(cn_req),
      .reg_rsp_o(cn_rsp)
  );

  // ---------------------------------------------------------------- LINKS
  // Sender side (*_tx, im_cm_setup) and receiver side, with the injection XOR between them
  rsf_link_beat_t direct_tx[K][K];  // [im][om], leaving the IM
  rsf_link_beat_t direct_rx[K][K];  // [om][im], after the CM-latency delay
  rsf_link_beat_t cm_in[C][K];  // [cm][im]
  rsf_cm_setup_t cm_setup[C][K];  // [cm][im]
  rsf_link_beat_t cm_tx[C][K];  // [cm][om], leaving the CM
  rsf_link_beat_t cm_out[C][K];  // [cm][om]

  rsf_link_beat_t im_cm_tx[K][C];  // [im][cm], as the IM drives them
  rsf_cm_setup_t im_cm_setup[K][C];
  rsf_link_beat_t om_link[K][K+C];  // [om][link]

  for (genvar im = 0; im < K; im++) begin : g_direct
    for (genvar om = 0; om < K; om++) begin : g_link
      rsf_link_beat_t injected;

      rsf_link_inject u_inject (
          .beat_i(direct_tx[im][om]),
          .hit_i   (inj_link_hit && inj_link_kind == INJ_LINK_DIRECT &&
                    inj_link_a == MOD_W'(im) && inj_link_b == MOD_W'(om)),
          .bit_i(inj_link_bit),
          .fail_i(1'b0),
          .silent_i(1'b0),
          .beat_o(injected)
      );

      rsf_link_delay u_delay (
          .clk_i (clk_i),
          .rst_ni(rst_n),
          .beat_i(injected),
          .beat_o(direct_rx[om][im])
      );
    end
  end

  for (genvar cm = 0; cm < C; cm++) begin : g_cm_links
    for (genvar im = 0; im < K; im++) begin : g_in
      rsf_link_inject u_inject (
          .beat_i(im_cm_tx[im][cm]),
          .hit_i   (inj_link_hit && inj_link_kind == INJ_LINK_CM_IN &&
                    inj_link_a == MOD_W'(im) && inj_link_b == MOD_W'(cm)),
          .bit_i(inj_link_bit),
          .fail_i(inj_cm_fail[cm]),
          .silent_i(inj_cm_silent[cm]),
          .beat_o(cm_in[cm][im])
      );

      always_comb begin
        cm_setup[cm][im] = im_cm_setup[im][cm];
        cm_setup[cm][im].parity = im_cm_setup[im][cm].parity ^
            (inj_setup_hit && inj_setup_im == MOD_W'(im) && inj_setup_cm == CM_W'(cm));
        if (inj_cm_silent[cm]) begin
          cm_setup[cm][im] = '0;
        end
      end
    end
    for (genvar om = 0; om < K; om++) begin : g_out
      rsf_link_inject u_inject (
          .beat_i(cm_tx[cm][om]),
          .hit_i   (inj_link_hit && inj_link_kind == INJ_LINK_CM_OUT &&
                    inj_link_a == MOD_W'(cm) && inj_link_b == MOD_W'(om)),
          .bit_i(inj_link_bit),
          .fail_i(inj_cm_fail[cm]),
          .silent_i(inj_cm_silent[cm]),
          .beat_o(cm_out[cm][om])
      );
    end
  end

  for (genvar om = 0; om < K; om++) begin : g_om_links
    for (genvar im = 0; im < K; im++) begin : g_direct_in
      assign om_link[om][im] = direct_rx[om][im];
    end
    for (genvar cm = 0; cm < C; cm++) begin : g_cm_in
      assign om_link[om][K+cm] = cm_out[cm][om];
    end
  end
  // ---------------------------------------------------------------- INPUT MODULES
  for (genvar im = 0; im < K; im++) begin : g_im
    logic [BEAT_W-1:0] tdata[N];
    logic tvalid[N];
    logic tlast[N];
    logic tready[N];
    logic tready_base[N];
    logic tready_bypass[N];
    logic take[N];
    logic im_rst_n;
    rsf_mask_t im_mask;
    rsf_mask_t im_mask_next;

    // The IM's own reset, held by the fault manager during a restart
    rsf_reset_gate u_reset (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .run_i (im_run[im]),
        .rst_no(im_rst_n)
    );

    // An IM being restarted sees nothing in service, so it requests nothing and discards what it
    // holds. The other units keep the mask as it is.
    assign im_mask = im_active[im] ? mask : '0;
    assign im_mask_next = im_active_next[im] ? mask_next : '0;

    // An IM out of service takes no new cell. The cell source is held once it is between cells
    // and no beat is left waiting at the port, so the port never sees tvalid fall without a
    // transfer.
    for (genvar port = 0; port < N; port++) begin : g_port
      logic inside_q;  // the source is inside a cell
      logic hold_q;
      logic taken;
      logic inside_next;
      logic waiting;

      assign taken = cell_tvalid_i[im*N+port] && cell_tready_o[im*N+port];
      assign inside_next = taken ? !cell_tlast_i[im*N+port] : inside_q;
      assign waiting = tvalid[port] && !tready[port];

      always_ff @(posedge clk_i or negedge rst_n) begin
        if (!rst_n) begin
          inside_q <= 1'b0;
          hold_q   <= 1'b0;
        end else begin
          inside_q <= inside_next;
          hold_q   <= !im_active[im] && (hold_q || (!inside_next && !waiting));
        end
      end

      assign tdata[port] = cell_tdata_i[im*N+port];
      assign tvalid[port] = cell_tvalid_i[im*N+port] && !hold_q;
      assign tlast[port] = cell_tlast_i[im*N+port];
      assign cell_tready_o[im*N+port] = tready[port] && !hold_q;
      assign cell_tready_base_o[im*N+port] = tready_base[port] && !hold_q;
      assign cell_tready_bypass_o[im*N+port] = tready_bypass[port] && !hold_q;
      assign cell_take_o[im*N+port] = take[port];
    end

    rsf_input_module #(
        .CFG      (CFG),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t),
        .PACKET   (PACKET)
    ) u_input_module (
        .clk_i          (clk_i),
        .rst_ni         (im_rst_n),
        .keep_rst_ni    (rst_n),
        .im_index_i     (MOD_W'(im)),
        .ram_inject_i   (im_ram_inject[im]),
        .epoch_i        (im_epoch[im]),
        .phase_i        (phase),
        .slot_i         (slot),
        .ctrl_i         (ctrl),
        .mask_i         (im_mask),
        .mask_next_i    (im_mask_next),
        .s_axis_tdata_i (tdata),
        .s_axis_tvalid_i(tvalid),
        .s_axis_tlast_i (tlast),
        .s_axis_tready_o(tready),
        .tready_base_o  (tready_base),
        .tready_bypass_o(tready_bypass),
        .cell_take_o    (take),
        .req_o          (im_req_msg[im]),
        .gnt_i          (im_gnt_msg[im]),
        .acc_o          (im_acc_msg[im]),
        .cnf_i          (im_cnf_msg[im]),
        .xoff_i         (im_xoff[im]),
        .direct_o       (direct_tx[im]),
        .cm_o           (im_cm_tx[im]),
        .cm_setup_o     (im_cm_setup[im]),
        .reg_req_i      (im_req[im]),
        .reg_rsp_o      (im_rsp[im]),
        .mc_reg_req_i   (mc_req),
        .mc_reg_rsp_o   (mc_rsp[im]),
        .err_o          (im_err[im])
    );
  end

  // ---------------------------------------------------------------- CENTRAL MODULES
  for (genvar cm = 0; cm < C; cm++) begin : g_cm
    logic [CM_ERR_W-1:0] err;
    logic cm_rst_n;

    // The CM's own reset, held by the fault manager during a restart
    rsf_reset_gate u_reset (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .run_i (cm_run[cm]),
        .rst_no(cm_rst_n)
    );

    rsf_central_module #(
        .CFG      (CFG),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t)
    ) u_central_module (
        .clk_i     (clk_i),
        .rst_ni    (cm_rst_n),
        .cm_index_i(CM_W'(cm)),
        .phase_i   (phase),
        .mask_i    (mask),
        .in_i      (cm_in[cm]),
        .setup_i   (cm_setup[cm]),
        .out_o     (cm_tx[cm]),
        .reg_req_i (cm_req[cm]),
        .reg_rsp_o (cm_rsp[cm]),
        .err_o     (err)
    );

    // The CM reports a link error and a failed cell check per input, and both count against the
    // link. Its bad-setup bit is the message event.
    assign cm_err[cm] = {err[2*K], 3'd0, MAX_LINKS'(err[K-1:0] | err[2*K-1:K])};
  end

  // ---------------------------------------------------------------- OUTPUT MODULES
  for (genvar om = 0; om < K; om++) begin : g_om
    logic [BEAT_W-1:0] tdata[N];
    logic tvalid[N];
    logic tlast[N];
    logic [7:0] tuser[N];
    logic tready[N];
    logic desc_valid[N];
    logic desc_ready[N];
    rsf_pkt_desc_t desc[N];
    logic read_valid[N];
    logic read_ready[N];
    logic [OB_ADDR_W-1:0] read_addr[N];
    logic release_valid[N];
    logic release_ready[N];
    logic [OB_ADDR_W-1:0] release_addr[N];
    logic beat_valid[N];
    logic beat_ready[N];
    logic [BEAT_W-1:0] beat_data[N];
    logic [SIDE_W-1:0] beat_side[N];
    logic beat_last[N];
    logic om_rst_n;

    // The OM's own reset, held by the fault manager during a restart
    rsf_reset_gate u_reset (
        .clk_i (clk_i),
        .rst_ni(rst_n),
        .run_i (om_run[om]),
        .rst_no(om_rst_n)
    );

    for (genvar port = 0; port < N; port++) begin : g_port
      // Cells
      assign m_axis_tdata_o[om*N+port] = tdata[port];
      assign m_axis_tvalid_o[om*N+port] = tvalid[port];
      assign m_axis_tlast_o[om*N+port] = tlast[port];
      assign m_axis_tuser_o[om*N+port] = tuser[port];
      assign tready[port] = m_axis_tready_i[om*N+port];

      // Packet streams
      assign desc_valid_o[om*N+port] = desc_valid[port];
      assign desc_ready[port] = desc_ready_i[om*N+port];
      assign desc_o[om*N+port] = desc[port];
      assign read_valid[port] = read_valid_i[om*N+port];
      assign read_ready_o[om*N+port] = read_ready[port];
      assign read_addr[port] = read_addr_i[om*N+port];
      assign release_valid[port] = release_valid_i[om*N+port];
      assign release_ready_o[om*N+port] = release_ready[port];
      assign release_addr[port] = release_addr_i[om*N+port];
      assign beat_valid_o[om*N+port] = beat_valid[port];
      assign beat_ready[port] = beat_ready_i[om*N+port];
      assign beat_data_o[om*N+port] = beat_data[port];
      assign beat_side_o[om*N+port] = beat_side[port];
      assign beat_last_o[om*N+port] = beat_last[port];
    end

    rsf_output_module #(
        .CFG      (CFG),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t),
        .PACKET   (PACKET)
    ) u_output_module (
        .clk_i          (clk_i),
        .rst_ni         (om_rst_n),
        .keep_rst_ni    (rst_n),
        .om_index_i     (MOD_W'(om)),
        .ram_inject_i   (om_ram_inject[om]),
        .phase_i        (phase),
        .slot_i         (slot),
        .ctrl_i         (ctrl),
        .mask_i         (mask),
        .link_i         (om_link[om]),
        .req_i          (om_req_msg[om]),
        .gnt_o          (om_gnt_msg[om]),
        .acc_i          (om_acc_msg[om]),
        .cnf_o          (om_cnf_msg[om]),
        .xoff_o         (om_xoff[om]),
        .m_axis_tdata_o (tdata),
        .m_axis_tvalid_o(tvalid),
        .m_axis_tlast_o (tlast),
        .m_axis_tuser_o (tuser),
        .m_axis_tready_i(tready),
        .desc_valid_o   (desc_valid),
        .desc_ready_i   (desc_ready),
        .desc_o         (desc),
        .read_valid_i   (read_valid),
        .read_ready_o   (read_ready),
        .read_addr_i    (read_addr),
        .release_valid_i(release_valid),
        .release_ready_o(release_ready),
        .release_addr_i (release_addr),
        .beat_valid_o   (beat_valid),
        .beat_ready_i   (beat_ready),
        .beat_data_o    (beat_data),
        .beat_side_o    (beat_side),
        .beat_last_o    (beat_last),
        .reg_req_i      (om_req[om]),
        .reg_rsp_o      (om_rsp[om]),
        .err_o          (om_err[om]),
        .drained_o      (om_drained[om])
    );
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  for (genvar index = 0; index < K; index++) begin : g_module_checks
    // The packet variant's ports belong to its packet units, which run on the top reset.
    if (!PACKET) begin : g_cell_ports
      a_im_ports_quiet :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !im_run[index] |-> cell_tready_o[index*N+:N] == '0);
      // An OM in its own reset offers no new cell on its ports. Only a cell already on the line
      // stays until its last beat is taken.
      for (genvar port = index * N; port < index * N + N; port++) begin : g_om_port
        a_om_ports_quiet :
        assert property (@(posedge clk_i) disable iff (!rst_n)
            (!m_axis_tvalid_o[port] || (m_axis_tready_i[port] && m_axis_tlast_o[port])) ##1
            !om_run[index] |-> !m_axis_tvalid_o[port]);
      end
    end
    for (genvar om = 0; om < K; om++) begin : g_idle_links
      a_im_links_idle :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !im_run[index] |-> direct_tx[index][om].kind == LINK_IDLE && !im_req_msg[index][0][om].valid
          && !im_acc_msg[index][0][om].valid);
    end
    for (genvar cm = 0; cm < C; cm++) begin : g_idle_setups
      a_im_setups_quiet :
      assert property (@(posedge clk_i) disable iff (!rst_n)
          !im_run[index] |-> !im_cm_setup[index][cm].valid && im_cm_tx[index][cm].kind == LINK_IDLE);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
