// Egress packet reassembly: contexts per source and class over cells held in the output buffer.
module rsf_pkt_reassembly
  import rsf_pkg::*;
  import rsf_pkt_reasm_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [         PORT_W-1:0] port_index_i,
    input  logic          [                1:0] phase_i,
    input  rsf_ctrl_t                           ctrl_i,
    input  logic                                desc_valid_i,
    output logic                                desc_ready_o,
    input  rsf_pkt_desc_t                       desc_i,
    output logic                                read_valid_o,
    input  logic                                read_ready_i,
    output logic          [    CELL_ADDR_W-1:0] read_addr_o,
    output logic                                release_valid_o,
    input  logic                                release_ready_i,
    output logic          [    CELL_ADDR_W-1:0] release_addr_o,
    input  logic                                beat_valid_i,
    output logic                                beat_ready_o,
    input  logic          [         BEAT_W-1:0] beat_data_i,
    input  logic          [         SIDE_W-1:0] beat_side_i,
    input  logic                                beat_last_i,
    output logic          [     PKT_BEAT_W-1:0] m_axis_tdata_o,
    output logic          [     PKT_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                                m_axis_tvalid_o,
    output logic                                m_axis_tlast_o,
    output logic          [PKT_TUSER_OUT_W-1:0] m_axis_tuser_o,
    input  logic                                m_axis_tready_i,
    output logic                                stalled_o,
    input  reg_req_t                            reg_req_i,
    output reg_rsp_t                            reg_rsp_o
);

  localparam int unsigned ADDR_W = $clog2(CFG.ob_cells);
  localparam int unsigned LIST_COUNT_W = ADDR_W + 1;
  localparam int unsigned SLOT_COUNT_W = TIME_W + 4;  // time in units of 16 slots
  localparam int unsigned COUNTERS = 10;

  typedef enum int unsigned {
    CNT_PACKETS,
    CNT_MISSING,
    CNT_DUPLICATE,
    CNT_INDEX,
    CNT_ERROR,
    CNT_TIMEOUT,
    CNT_PARTIAL,
    CNT_ABORTED,
    CNT_STALL,
    CNT_STALLS
  } counter_e;

  typedef struct packed {
    context_state_e            state;
    logic [PKT_NUMBER_W-1:0]   packet;
    logic [PKT_INDEX_W-1:0]    next_index;
    logic [ADDR_W-1:0]         head;
    logic [ADDR_W-1:0]         tail;
    logic [PACKET_COUNT_W-1:0] count;
    logic [TIME_W-1:0]         time_unit;
    logic [SEQ_W-1:0]          expected;    // next unicast stamp
    logic [EPOCH_W-1:0]        epoch;
  } context_t;

  typedef struct packed {
    logic [ADDR_W-1:0]       head;
    logic [ADDR_W-1:0]       tail;
    logic [LIST_COUNT_W-1:0] count;
  } list_t;

  // ---------------------------------------------------------------- STATE
  logic enable_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [TIME_W-1:0] now;
  logic [CONTEXTS-1:0] context_valid;
  logic [CONTEXTS-1:0] sequence_valid;
  logic [PARTIAL_W-1:0] partial;
  logic [TIME_W-1:0] timeout_q;
  logic [PARTIAL_W-1:0] partial_max_q;

  assign now = slot_count_q[SLOT_COUNT_W-1-:TIME_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      slot_count_q <= '0;
    end else begin
      enable_q <= 1'b1;
      if (phase_i == 2'd0) begin
        slot_count_q <= slot_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- CONTEXT RAM
  logic context_re;
  logic [CONTEXT_INDEX_W-1:0] context_raddr;
  context_t context_rdata;
  logic context_we;
  logic [CONTEXT_INDEX_W-1:0] context_waddr;
  context_t context_wdata;

  rsf_ram_1r1w #(
      .WIDTH($bits(context_t)),
      .DEPTH(CONTEXTS)
  ) u_contexts (
      .clk_i  (clk_i),
      .we_i   (context_we),
      .waddr_i(context_waddr),
      .wdata_i(context_wdata),
      .re_i   (context_re),
      .raddr_i(context_raddr),
      .rdata_o(context_rdata)
  );

  // ---------------------------------------------------------------- DESCRIPTOR STAGE
  logic desc_take;
  logic [CONTEXT_INDEX_W-1:0] desc_context;
  logic [CONTEXT_INDEX_W-1:0] desc_context_q;
  logic [ADDR_W-1:0] desc_addr_q;
  logic step_q;
  context_t step_context_q;
  logic step_valid_q;
  logic step_link_q;
  logic step_release_old_q;
  target_e step_target_q;
  list_t step_chain_q;
  list_t step_old_q;
  logic step_class_q;
  logic step_partial_add_q;
  logic step_partial_remove_q;
  logic [PACKET_COUNT_W-1:0] step_partial_count_q;
  logic step_sequence_q;
  logic [1:0] event_missing;
  logic event_duplicate;
  logic event_index;
  logic event_error;
  logic event_partial;
  logic [SEQ_W-1:0] event_lost;
  logic event_reordered;

  rsf_pkt_reasm_desc #(
      .CFG      (CFG),
      .context_t(context_t),
      .list_t   (list_t)
  ) u_desc (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .phase_i              (phase_i),
      .enable_i             (enable_q),
      .desc_valid_i         (desc_valid_i),
      .desc_ready_o         (desc_ready_o),
      .desc_i               (desc_i),
      .context_rdata_i      (context_rdata),
      .context_valid_i      (context_valid),
      .sequence_valid_i     (sequence_valid),
      .now_i                (now),
      .partial_i            (partial),
      .partial_max_i        (partial_max_q),
      .desc_take_o          (desc_take),
      .desc_context_o       (desc_context),
      .desc_context_q_o     (desc_context_q),
      .desc_addr_q_o        (desc_addr_q),
      .step_o               (step_q),
      .step_context_o       (step_context_q),
      .step_valid_o         (step_valid_q),
      .step_link_o          (step_link_q),
      .step_release_old_o   (step_release_old_q),
      .step_target_o        (step_target_q),
      .step_chain_o         (step_chain_q),
      .step_old_o           (step_old_q),
      .step_class_o         (step_class_q),
      .step_partial_add_o   (step_partial_add_q),
      .step_partial_remove_o(step_partial_remove_q),
      .step_partial_count_o (step_partial_count_q),
      .step_sequence_o      (step_sequence_q),
      .missing_o            (event_missing),
      .duplicate_o          (event_duplicate),
      .index_o              (event_index),
      .error_o              (event_error),
      .partial_o            (event_partial),
      .lost_o               (event_lost),
      .reordered_o          (event_reordered)
  );

  // ---------------------------------------------------------------- TIMEOUT SWEEP
  logic [CONTEXT_INDEX_W-1:0] sweep_index_q;
  logic sweep_expire_q;
  logic sweep_release_q;
  list_t sweep_chain_q;
  logic [PACKET_COUNT_W-1:0] sweep_count_q;
  context_t sweep_dropping;

  rsf_pkt_reasm_sweep #(
      .CFG      (CFG),
      .context_t(context_t),
      .list_t   (list_t)
  ) u_sweep (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .context_rdata_i (context_rdata),
      .context_valid_i (context_valid),
      .timeout_i       (timeout_q),
      .now_i           (now),
      .desc_take_i     (desc_take),
      .desc_context_i  (desc_context),
      .sweep_index_o   (sweep_index_q),
      .sweep_expire_o  (sweep_expire_q),
      .sweep_release_o (sweep_release_q),
      .sweep_chain_o   (sweep_chain_q),
      .sweep_count_o   (sweep_count_q),
      .sweep_dropping_o(sweep_dropping)
  );

  // Context reads: the descriptor in phase 0, the sweep in phase 3. Writes: the sweep's
  // dropping context in phase 1, the decision in phase 2.
  always_comb begin
    context_re = 1'b0;
    context_raddr = desc_context;
    if (desc_take) begin
      context_re = 1'b1;
    end else if (phase_i == 2'd3) begin
      context_re = 1'b1;
      context_raddr = sweep_index_q;
    end

    context_we = step_q && (phase_i == 2'd2);
    context_waddr = desc_context_q;
    context_wdata = step_context_q;
    if (phase_i == 2'd1 && sweep_expire_q && sweep_release_q) begin
      context_we = 1'b1;
      context_waddr = sweep_index_q;
      context_wdata = sweep_dropping;
    end
  end

  // ---------------------------------------------------------------- LIST STAGE
  logic walk_pop;
  logic walk_first;
  logic walk_end;
  logic request_room;

  rsf_pkt_reasm_lists #(
      .CFG   (CFG),
      .list_t(list_t)
  ) u_lists (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .phase_i              (phase_i),
      .desc_context_i       (desc_context_q),
      .desc_addr_i          (desc_addr_q),
      .step_i               (step_q),
      .step_valid_i         (step_valid_q),
      .step_link_i          (step_link_q),
      .step_release_old_i   (step_release_old_q),
      .step_target_i        (step_target_q),
      .step_chain_i         (step_chain_q),
      .step_old_i           (step_old_q),
      .step_class_i         (step_class_q),
      .step_partial_add_i   (step_partial_add_q),
      .step_partial_remove_i(step_partial_remove_q),
      .step_partial_count_i (step_partial_count_q),
      .step_sequence_i      (step_sequence_q),
      .sweep_index_i        (sweep_index_q),
      .sweep_expire_i       (sweep_expire_q),
      .sweep_release_i      (sweep_release_q),
      .sweep_chain_i        (sweep_chain_q),
      .sweep_count_i        (sweep_count_q),
      .read_valid_o         (read_valid_o),
      .read_ready_i         (read_ready_i),
      .read_addr_o          (read_addr_o),
      .release_valid_o      (release_valid_o),
      .release_ready_i      (release_ready_i),
      .release_addr_o       (release_addr_o),
      .request_room_i       (request_room),
      .walk_pop_o           (walk_pop),
      .walk_first_o         (walk_first),
      .walk_end_o           (walk_end),
      .context_valid_o      (context_valid),
      .sequence_valid_o     (sequence_valid),
      .partial_o            (partial)
  );

  // ---------------------------------------------------------------- SEND
  logic packet_sent;
  logic packet_aborted;
  logic error_discard;
  logic stall_discard;
  logic stall_declared;
  logic stalled;

  rsf_pkt_send #(
      .CFG(CFG)
  ) u_send (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_index_i    (port_index_i),
      .phase_i         (phase_i),
      .ctrl_i          (ctrl_i),
      .request_i       (walk_pop),
      .request_first_i (walk_first),
      .request_last_i  (walk_end),
      .request_room_o  (request_room),
      .beat_valid_i    (beat_valid_i),
      .beat_ready_o    (beat_ready_o),
      .beat_data_i     (beat_data_i),
      .beat_side_i     (beat_side_i),
      .beat_last_i     (beat_last_i),
      .m_axis_tdata_o  (m_axis_tdata_o),
      .m_axis_tkeep_o  (m_axis_tkeep_o),
      .m_axis_tvalid_o (m_axis_tvalid_o),
      .m_axis_tlast_o  (m_axis_tlast_o),
      .m_axis_tuser_o  (m_axis_tuser_o),
      .m_axis_tready_i (m_axis_tready_i),
      .stalled_o       (stalled_o),
      .stalled_status_o(stalled),
      .packet_sent_o   (packet_sent),
      .packet_aborted_o(packet_aborted),
      .error_discard_o (error_discard),
      .stall_discard_o (stall_discard),
      .stall_declared_o(stall_declared)
  );

  // ---------------------------------------------------------------- REGISTERS
  logic [COUNTERS-1:0][1:0] counter_step;

  always_comb begin
    counter_step = '0;
    counter_step[CNT_PACKETS] = 2'(packet_sent);
    counter_step[CNT_MISSING] = event_missing;
    counter_step[CNT_DUPLICATE] = 2'(event_duplicate);
    counter_step[CNT_INDEX] = 2'(event_index);
    counter_step[CNT_ERROR] = 2'(event_error) + 2'(error_discard);
    counter_step[CNT_TIMEOUT] = 2'((phase_i == 2'd1) && sweep_release_q && sweep_expire_q);
    counter_step[CNT_PARTIAL] = 2'(event_partial);
    counter_step[CNT_ABORTED] = 2'(packet_aborted);
    counter_step[CNT_STALL] = 2'(stall_discard);
    counter_step[CNT_STALLS] = 2'(stall_declared);
  end

  rsf_pkt_reassembly_regs #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (COUNTERS),
      .TIME_W   (TIME_W),
      .PARTIAL_W(PARTIAL_W)
  ) u_regs (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .step_i       (counter_step),
      .lost_i       (event_lost),
      .reordered_i  (event_reordered),
      .stalled_i    (stalled),
      .partial_i    (partial),
      .timeout_o    (timeout_q),
      .partial_max_o(partial_max_q),
      .reg_req_i    (reg_req_i),
      .reg_rsp_o    (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_context_write_phases :
  assert property (context_we |-> phase_i == 2'd1 || phase_i == 2'd2);
  a_context_read_phases :
  assert property (context_re |-> phase_i == 2'd0 || phase_i == 2'd3);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
