// Input module: ingress ports, multicast table, input buffer, input arbiter and transfer stage.
module rsf_input_module
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  bit          PACKET    = 1'b0,             // complete-packet queueing
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned N         = CFG.ports_per_module,
    localparam int unsigned K         = CFG.modules,
    localparam int unsigned C         = CFG.cms,
    localparam int unsigned ERR_W     = MAX_LINKS + 4
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic                          keep_rst_ni,   // fabric reset, kept through an IM reset
    input  logic            [  MOD_W-1:0] im_index_i,
    input  rsf_ram_inject_t               ram_inject_i,
    input  logic            [EPOCH_W-1:0] epoch_i,
    input  logic            [        1:0] phase_i,
    // verilator lint_off UNUSEDSIGNAL
    // The slot number is not needed inside the module.
    input  logic            [ SLOT_W-1:0] slot_i,
    // verilator lint_on UNUSEDSIGNAL
    input  rsf_ctrl_t                     ctrl_i,
    input  rsf_mask_t                     mask_i,
    input  rsf_mask_t                     mask_next_i,
    // ingress
    input  logic            [ BEAT_W-1:0] s_axis_tdata_i [    N],
    input  logic                          s_axis_tvalid_i[    N],
    input  logic                          s_axis_tlast_i [    N],
    output logic                          s_axis_tready_o[    N],
    output logic                          tready_base_o  [    N],
    output logic                          tready_bypass_o[    N],
    output logic                          cell_take_o    [    N],  // input buffer takes the head
    // control network
    output rsf_req_msg_t                  req_o          [LANES][K],
    input  rsf_ack_msg_t                  gnt_i          [LANES][K],
    output rsf_ack_msg_t                  acc_o          [LANES][K],
    input  rsf_ack_msg_t                  cnf_i          [LANES][K],
    input  rsf_xoff_msg_t                 xoff_i         [    K],
    // links
    output rsf_link_beat_t                direct_o       [    K],
    output rsf_link_beat_t                cm_o           [    C],
    output rsf_cm_setup_t                 cm_setup_o     [    C],
    // registers
    input  reg_req_t                      reg_req_i,
    output reg_rsp_t                      reg_rsp_o,
    input  reg_req_t                      mc_reg_req_i,
    output reg_rsp_t                      mc_reg_rsp_o,
    // errors
    output logic            [  ERR_W-1:0] err_o
);

  localparam int unsigned ERR_CORRECTED = MAX_LINKS;
  localparam int unsigned ERR_UNCORRECTABLE = MAX_LINKS + 1;
  localparam int unsigned ERR_FATAL = MAX_LINKS + 2;
  localparam int unsigned ERR_MESSAGE = MAX_LINKS + 3;
  localparam int unsigned MSG_KINDS = 5;  // request, grant, accept, confirm, xoff
  localparam int unsigned UNIT_W = 4;
  localparam logic [UNIT_W-1:0] UNIT_BUFFER = 4'd0;
  localparam logic [UNIT_W-1:0] UNIT_ARBITER = 4'd1;
  localparam logic [UNIT_W-1:0] UNIT_TRANSFER = 4'd2;
  localparam logic [UNIT_W-1:0] UNIT_PORTS = 4'd3;

  // REGISTER DECODE
  logic [UNIT_W-1:0] unit;
  logic [LPORT_W-1:0] port_select;
  logic port_mapped;
  reg_req_t buffer_req;
  reg_req_t arbiter_req;
  reg_req_t transfer_req;
  reg_req_t port_req[N];
  reg_rsp_t buffer_rsp;
  reg_rsp_t arbiter_rsp;
  reg_rsp_t transfer_rsp;
  reg_rsp_t port_rsp[N];

  assign unit = reg_req_i.addr[15:12];
  assign port_select = reg_req_i.addr[10:8];
  assign port_mapped = !reg_req_i.addr[11] && 32'(port_select) < N;

  // Every unit sees its own offset with the unit and port bits cleared. The ingress ports
  // decode addr[15:8] as part of their window and answer error when it is not zero.
  always_comb begin
    buffer_req = reg_req_i;
    arbiter_req = reg_req_i;
    transfer_req = reg_req_i;
    buffer_req.valid = reg_req_i.valid && unit == UNIT_BUFFER;
    arbiter_req.valid = reg_req_i.valid && unit == UNIT_ARBITER;
    transfer_req.valid = reg_req_i.valid && unit == UNIT_TRANSFER;
    buffer_req.addr = {4'b0, reg_req_i.addr[11:0]};
    arbiter_req.addr = {4'b0, reg_req_i.addr[11:0]};
    transfer_req.addr = {4'b0, reg_req_i.addr[11:0]};
    for (int unsigned port = 0; port < N; port++) begin
      port_req[port] = reg_req_i;
      port_req[port].valid = reg_req_i.valid && unit == UNIT_PORTS && port_mapped
                          && 32'(port_select) == port;
      port_req[port].addr = {8'b0, reg_req_i.addr[7:0]};
    end
  end

  // Each unit answers one cycle after its request, so the answer is picked by the unit
  // selected one cycle earlier. Unmapped addresses are answered here.
  logic [UNIT_W-1:0] unit_q;
  logic [LPORT_W-1:0] port_q;
  logic unmapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      unit_q     <= '0;
      port_q     <= '0;
      unmapped_q <= 1'b0;
    end else begin
      unit_q <= unit;
      port_q <= port_select;
      unmapped_q <= reg_req_i.valid && (unit > UNIT_PORTS || (unit == UNIT_PORTS && !port_mapped));
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    if (unmapped_q) begin
      reg_rsp_o.ready = 1'b1;
      reg_rsp_o.error = 1'b1;
    end else begin
      unique case (unit_q)
        UNIT_BUFFER:   reg_rsp_o = buffer_rsp;
        UNIT_ARBITER:  reg_rsp_o = arbiter_rsp;
        UNIT_TRANSFER: reg_rsp_o = transfer_rsp;
        UNIT_PORTS:    reg_rsp_o = port_rsp[32'(port_q)%N];
        default:       reg_rsp_o = '0;
      endcase
    end
  end

  // INGRESS PORTS
  rsf_ib_occupancy_t occupancy;
  logic [N-1:0] admit;
  logic lookup_valid[N];
  logic [GROUP_W-1:0] lookup_group[N];
  logic [MAX_PORTS-1:0] lookup_map[N];
  logic [N-1:0] cell_valid;
  logic [N-1:0] cell_ready;
  rsf_ib_cell_t [N-1:0] cell_data;

  for (genvar port = 0; port < N; port++) begin : g_port
    assign cell_take_o[port] = cell_ready[port];

    rsf_ingress_port #(
        .CFG      (CFG),
        .PACKET   (PACKET),
        .reg_req_t(reg_req_t),
        .reg_rsp_t(reg_rsp_t)
    ) u_ingress (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .port_index_i   (PORT_W'(im_index_i) * PORT_W'(N) + PORT_W'(port)),
        .phase_i        (phase_i),
        .ctrl_i         (ctrl_i),
        .mask_i         (mask_i),
        .mask_next_i    (mask_next_i),
        .s_axis_tdata_i (s_axis_tdata_i[port]),
        .s_axis_tvalid_i(s_axis_tvalid_i[port]),
        .s_axis_tlast_i (s_axis_tlast_i[port]),
        .s_axis_tready_o(s_axis_tready_o[port]),
        .ready_base_o   (tready_base_o[port]),
        .ready_bypass_o (tready_bypass_o[port]),
        .occupancy_i    (occupancy),
        .admit_o        (admit[port]),
        .lookup_valid_o (lookup_valid[port]),
        .lookup_group_o (lookup_group[port]),
        .lookup_map_i   (lookup_map[port]),
        .cell_valid_o   (cell_valid[port]),
        .cell_ready_i   (cell_ready[port]),
        .cell_o         (cell_data[port]),
        .reg_req_i      (port_req[port]),
        .reg_rsp_o      (port_rsp[port])
    );
  end

  rsf_mcast_table #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_mcast_table (
      .clk_i         (clk_i),
      .rst_ni        (keep_rst_ni),
      .lookup_valid_i(lookup_valid),
      .lookup_group_i(lookup_group),
      .lookup_map_o  (lookup_map),
      .reg_req_i     (mc_reg_req_i),
      .reg_rsp_o     (mc_reg_rsp_o)
  );

  // INPUT BUFFER
  rsf_queue_counts_t enq_counts;
  logic plan_valid;
  rsf_plan_t plan;
  logic credit_valid;
  rsf_queue_counts_t credit;
  logic [NUM_CLASSES-1:0] mc_head_valid;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms;
  rsf_read_tag_t [N-1:0][BANKS_PER_GROUP-1:0] return_tag;
  logic [N-1:0][BANKS_PER_GROUP-1:0][ROW_W-1:0] return_row;
  rsf_link_plan_t link_plan;
  logic frozen;
  logic parity_error;
  logic write_drop;
  logic [MSG_KINDS-1:0] arbiter_parity_error;

  rsf_input_buffer #(
      .CFG      (CFG),
      .PACKET   (PACKET),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_buffer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .im_index_i     (im_index_i),
      .phase_i        (phase_i),
      .mask_i         (mask_i),
      .ram_inject_i   (ram_inject_i),
      .cell_valid_i   (cell_valid),
      .cell_ready_o   (cell_ready),
      .cell_i         (cell_data),
      .admit_i        (admit),
      .occupancy_o    (occupancy),
      .write_hold_i   ('0),
      .enq_counts_o   (enq_counts),
      .plan_valid_i   (plan_valid),
      .plan_i         (plan),
      .credit_valid_o (credit_valid),
      .credit_o       (credit),
      .mc_head_valid_o(mc_head_valid),
      .mc_head_oms_o  (mc_head_oms),
      .return_tag_o   (return_tag),
      .return_row_o   (return_row),
      .link_plan_o    (link_plan),
      .reg_req_i      (buffer_req),
      .reg_rsp_o      (buffer_rsp),
      .frozen_o       (frozen),
      .parity_error_o (parity_error),
      .write_drop_o   (write_drop)
  );

  // INPUT ARBITER
  logic mc_head_valid_list[NUM_CLASSES];
  logic [MAX_MODULES-1:0] mc_head_oms_list[NUM_CLASSES];

  for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_mc_head
    assign mc_head_valid_list[cls] = mc_head_valid[cls];
    assign mc_head_oms_list[cls]   = mc_head_oms[cls];
  end

  rsf_input_arbiter #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_arbiter (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .im_index_i     (im_index_i),
      .phase_i        (phase_i),
      .ctrl_i         (ctrl_i),
      .mask_i         (mask_i),
      .enq_counts_i   (enq_counts),
      .plan_valid_o   (plan_valid),
      .plan_o         (plan),
      .credit_valid_i (credit_valid),
      .credit_i       (credit),
      .req_o          (req_o),
      .gnt_i          (gnt_i),
      .acc_o          (acc_o),
      .cnf_i          (cnf_i),
      .xoff_i         (xoff_i),
      .mc_head_valid_i(mc_head_valid_list),
      .mc_head_oms_i  (mc_head_oms_list),
      .reg_req_i      (arbiter_req),
      .reg_rsp_o      (arbiter_rsp),
      .parity_error_o (arbiter_parity_error)
  );

  // TRANSFER
  rsf_link_beat_t [K-1:0] direct;
  rsf_link_beat_t [C-1:0] cm;
  rsf_cm_setup_t [C-1:0] cm_setup;
  logic ecc_corrected;
  logic ecc_drop;

  logic [K-1:0] direct_up;

  for (genvar om = 0; om < K; om++) begin : g_direct_up
    assign direct_up[om] = mask_i.direct[im_index_i][om] && mask_i.om[om];
  end

  rsf_transfer #(
      .CFG      (CFG),
      .PACKET   (PACKET),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_transfer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .keep_rst_ni    (keep_rst_ni),
      .im_index_i     (im_index_i),
      .epoch_i        (epoch_i),
      .phase_i        (phase_i),
      .direct_up_i    (direct_up),
      .cm_up_i        (mask_i.cm[C-1:0]),
      .return_tag_i   (return_tag),
      .return_row_i   (return_row),
      .link_plan_i    (link_plan),
      .direct_o       (direct),
      .cm_o           (cm),
      .cm_setup_o     (cm_setup),
      .reg_req_i      (transfer_req),
      .reg_rsp_o      (transfer_rsp),
      .ecc_corrected_o(ecc_corrected),
      .ecc_drop_o     (ecc_drop)
  );

  for (genvar om = 0; om < K; om++) begin : g_direct
    assign direct_o[om] = direct[om];
  end

  for (genvar cm_index = 0; cm_index < C; cm_index++) begin : g_cm
    assign cm_o[cm_index] = cm[cm_index];
    assign cm_setup_o[cm_index] = cm_setup[cm_index];
  end

  // ERRORS
  // Write drops and the frozen state are seen through the buffer registers only.
  logic unused_status;

  assign unused_status = write_drop || frozen;

  always_comb begin
    err_o = '0;
    err_o[ERR_CORRECTED] = ecc_corrected;
    err_o[ERR_UNCORRECTABLE] = ecc_drop;
    err_o[ERR_FATAL] = parity_error;
    err_o[ERR_MESSAGE] = |arbiter_parity_error;
  end

endmodule
