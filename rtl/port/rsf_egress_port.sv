// Egress cell port: store-and-forward cell FIFO, CRC, route and sequence checks, AXI4-Stream out.
module rsf_egress_port
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    // The fabric reset, on which the line stage keeps its cells through rst_ni
    input  logic                   keep_rst_ni,
    input  logic      [PORT_W-1:0] port_index_i,
    input  logic      [       1:0] phase_i,
    // Only the stall limit is used, and a register write clears whatever its data.
    // verilator lint_off UNUSEDSIGNAL
    input  rsf_ctrl_t              ctrl_i,
    input  logic                   beat_valid_i,
    output logic                   beat_ready_o,
    input  logic      [BEAT_W-1:0] beat_data_i,
    input  logic      [SIDE_W-1:0] beat_side_i,
    input  logic                   beat_last_i,
    output logic      [BEAT_W-1:0] m_axis_tdata_o,
    output logic                   m_axis_tvalid_o,
    output logic                   m_axis_tlast_o,
    output logic      [       7:0] m_axis_tuser_o,
    input  logic                   m_axis_tready_i,
    output logic                   stalled_o,
    output logic                   idle_o,
    input  reg_req_t               reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t               reg_rsp_o
);

  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned LPORT_BITS = $clog2(N);
  localparam int unsigned SLOTS = 2;
  localparam int unsigned CONTEXTS = MAX_PORTS * NUM_CLASSES;
  localparam int unsigned CONTEXT_W = $clog2(CONTEXTS);
  localparam int unsigned ENTRY_W = SEQ_W + EPOCH_W;  // expected stamp and epoch
  localparam int unsigned CRC_W = 32;
  localparam int unsigned TUSER_W = 8;
  localparam int unsigned TIMER_W = 17;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTERS = 7;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;

  typedef enum int unsigned {
    CNT_SENT,
    CNT_CRC,
    CNT_MISROUTE,
    CNT_LOST,
    CNT_REORDERED,
    CNT_STALL_DROP,
    CNT_STALL_EVENT
  } counter_e;

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0]   expected;
  } context_t;

  // ---------------------------------------------------------------- STATE
  logic enable_q;

  // Receive
  logic receive_active_q;  // inside a cell, beats 1 to 3 expected
  logic [1:0] receive_beat_q;
  logic receive_slot_q;  // slot of the cell being received
  logic next_slot_q;  // slot of the next cell, alternates per cell
  logic receive_drop_q;  // cell dropped because the port is stalled
  logic receive_sync_q;  // the item is a sync marker, flagged in beat 1 side
  rsf_tag_t receive_tag_q;
  logic [CRC_W-1:0] receive_crc_q;
  logic misroute_q;
  context_t context_q;
  logic context_load_q;
  logic context_forward_q;
  context_t context_forward_data_q;

  // Verdict, one cycle after beat 3
  logic verdict_q;
  logic verdict_slot_q;
  logic verdict_drop_q;
  logic verdict_misroute_q;
  logic verdict_sync_q;
  // verilator lint_off UNUSEDSIGNAL
  rsf_tag_t verdict_tag_q;  // routing fields were checked at beat 0
  // verilator lint_on UNUSEDSIGNAL
  logic [CRC_W-1:0] verdict_crc_q;
  logic [CRC_W-1:0] verdict_expected_q;
  context_t verdict_context_q;

  // Slots
  logic [BEAT_W-1:0] slot_beats_q[SLOTS][BEATS];
  logic [TUSER_W-1:0] slot_user_q[SLOTS];
  logic slot_ready_q[SLOTS];
  logic [1:0] slot_sent_q[SLOTS];
  logic older_q;  // slot sent first when both are ready
  logic line_q;  // a cell is on the line: offered and its last beat not taken

  // Sequence contexts, epoch and stamp in RAM, valid bits in flops
  logic [CONTEXTS-1:0] context_valid_q;

  // Stall
  logic [TIMER_W-1:0] stall_timer_q;
  logic stalled_q;
  logic [SEQ_W-1:0] lost_gap_q;
  logic lost_gap_valid_q;

  // Registered outputs
  logic beat_ready_q;
  logic stalled_port_q;
  logic idle_receive_q;  // stalled, or no cell arriving and no verdict pending
  logic idle_slots_q;  // stalled, or both slots empty

  // ---------------------------------------------------------------- RECEIVE
  rsf_tag_t beat_tag;
  logic beat_take;
  logic cell_start;
  logic write_slot;
  logic [1:0] write_beat;
  logic dropping;
  logic [CRC_W-1:0] crc_tag;
  logic [CRC_W-1:0] crc_base;
  logic [CRC_W-1:0] crc_step;

  assign beat_tag = rsf_tag_t'(beat_side_i);
  assign write_slot = receive_active_q ? receive_slot_q : next_slot_q;
  assign write_beat = receive_active_q ? receive_beat_q : 2'd0;
  assign dropping = stalled_q || (receive_active_q && receive_drop_q);

  // A slot still sending its previous cell takes beat b of the next cell once beat b has left.
  logic write_allowed;
  logic beat_ready;

  assign write_allowed = !slot_ready_q[write_slot] || (slot_sent_q[write_slot] > write_beat);
  assign beat_ready = enable_q && (dropping || write_allowed);

  // The port has a flop of its own, so the wide load of beat_take stays off the output path.
  assign beat_ready_o = beat_ready_q;
  assign beat_take = beat_valid_i && beat_ready;
  assign cell_start = beat_take && !receive_active_q;

  // The tag bytes go first, so beat 0 takes the tag step and then the data step of every beat.
  rsf_crc32 #(
      .BYTES(SIDE_W / 8)
  ) u_crc_tag (
      .crc_i (CRC_INIT),
      .data_i(beat_side_i),
      .crc_o (crc_tag)
  );

  assign crc_base = receive_active_q ? receive_crc_q : crc_tag;
  rsf_crc32 #(
      .BYTES(BEAT_W / 8)
  ) u_crc_data (
      .crc_i (crc_base),
      .data_i(beat_data_i),
      .crc_o (crc_step)
  );

  // ---------------------------------------------------------------- SEQUENCE CONTEXTS
  logic [CONTEXT_W-1:0] read_index;
  logic [CONTEXT_W-1:0] verdict_index;
  context_t context_rdata;
  context_t context_wdata;
  logic context_write;
  logic [SEQ_W-1:0] stamp_distance;
  logic context_known;
  logic in_order;
  logic stamp_ahead;
  logic stamp_behind;
  logic crc_good;
  logic item_good;
  logic cell_good;
  logic sync_good;
  logic sequence_checked;
  logic sync_ahead;

  assign read_index = {beat_tag.cls, beat_tag.src_port};
  assign verdict_index = {verdict_tag_q.cls, verdict_tag_q.src_port};

  assign crc_good = ~verdict_crc_q == verdict_expected_q;
  assign item_good = verdict_q && crc_good && !verdict_misroute_q;
  assign cell_good = item_good && !verdict_sync_q;
  assign sync_good = item_good && verdict_sync_q;
  assign sequence_checked = cell_good && !verdict_tag_q.mcast;
  assign context_known = context_valid_q[verdict_index]
      && (verdict_context_q.epoch == verdict_tag_q.epoch);
  assign stamp_distance = verdict_tag_q.seq - verdict_context_q.expected;
  assign in_order = stamp_distance == '0;
  assign stamp_ahead = !in_order && !stamp_distance[SEQ_W-1];
  assign stamp_behind = stamp_distance[SEQ_W-1];

  // A late stamp leaves the context where it is. A sync marker carries the stamp of the next
  // cell, so it only moves a known context forward to that stamp.
  assign sync_ahead = sync_good && !verdict_tag_q.mcast && context_known && stamp_ahead;
  assign context_write = (sequence_checked && !(context_known && stamp_behind)) || sync_ahead;
  assign context_wdata.epoch = verdict_tag_q.epoch;
  assign context_wdata.expected = verdict_sync_q ? verdict_tag_q.seq : verdict_tag_q.seq + 1'b1;

  rsf_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(CONTEXTS)
  ) u_contexts (
      .clk_i  (clk_i),
      .we_i   (context_write),
      .waddr_i(verdict_index),
      .wdata_i(context_wdata),
      .re_i   (cell_start),
      .raddr_i(read_index),
      .rdata_o(context_rdata)
  );

  // ---------------------------------------------------------------- TRANSMIT
  // The line stage (slots, order, stall) runs on the fabric reset and keeps both slots through
  // an OM reset. The cell on the line goes on as its beats are taken, and no other cell is
  // offered until the reset ends.
  logic send_slot;
  logic send;
  logic send_last;

  always_comb begin
    send_slot = slot_ready_q[1] && !slot_ready_q[0];
    if (slot_ready_q[0] && slot_ready_q[1]) begin
      send_slot = older_q;
    end
  end

  assign m_axis_tvalid_o = slot_ready_q[send_slot] && (enable_q || line_q);
  assign m_axis_tdata_o = slot_beats_q[send_slot][slot_sent_q[send_slot]];
  assign m_axis_tlast_o = slot_sent_q[send_slot] == 2'd3;
  assign m_axis_tuser_o = slot_user_q[send_slot];
  assign send = m_axis_tvalid_o && m_axis_tready_i;
  assign send_last = send && m_axis_tlast_o;

  // ---------------------------------------------------------------- CONTROL
  logic commit;
  logic stall_declare;
  logic [TUSER_W-1:0] verdict_user;

  assign commit = cell_good && !verdict_drop_q;
  assign verdict_user = {verdict_tag_q.mcast, verdict_tag_q.cls, verdict_tag_q.src_port};
  // A wait that reaches the limit in an OM reset is declared after it, where it is counted.
  assign stall_declare = m_axis_tvalid_o && !m_axis_tready_i && (phase_i == '0) && enable_q
      && (ctrl_i.stall_slots != '0) && (stall_timer_q >= TIMER_W'(ctrl_i.stall_slots)) && !stalled_q;

  // ---------------------------------------------------------------- NEXT STATE
  logic receive_active_d;
  logic [1:0] receive_beat_d;
  logic receive_slot_d;
  logic next_slot_d;
  logic receive_drop_d;
  logic verdict_d;
  logic slot_ready_d[SLOTS];
  logic [1:0] slot_sent_d[SLOTS];
  logic stalled_d;

  // Receive
  always_comb begin
    receive_active_d = receive_active_q;
    receive_beat_d = receive_beat_q;
    receive_slot_d = receive_slot_q;
    next_slot_d = next_slot_q;
    receive_drop_d = receive_drop_q;
    if (beat_take) begin
      receive_beat_d   = receive_beat_q + 1'b1;
      receive_active_d = 1'b1;
      if (cell_start) begin
        receive_slot_d = next_slot_q;
        next_slot_d = !next_slot_q;
        receive_drop_d = stalled_q;
      end else if (stalled_q) begin
        receive_drop_d = 1'b1;
      end
      if (receive_beat_q == 2'd3) begin
        receive_active_d = 1'b0;
      end
    end
  end

  assign verdict_d = beat_take && (receive_beat_q == 2'd3);

  // Line stage
  always_comb begin
    for (int s = 0; s < SLOTS; s++) begin
      slot_ready_d[s] = slot_ready_q[s];
      slot_sent_d[s]  = slot_sent_q[s];
    end
    if (send) begin
      slot_sent_d[send_slot] = slot_sent_q[send_slot] + 1'b1;
      if (send_last) begin
        slot_ready_d[send_slot] = 1'b0;
      end
    end
    if (commit) begin
      slot_ready_d[verdict_slot_q] = 1'b1;
      slot_sent_d[verdict_slot_q]  = '0;
    end

    stalled_d = stalled_q;
    if (m_axis_tready_i) begin
      stalled_d = 1'b0;
    end else if (stall_declare) begin
      stalled_d = 1'b1;
    end
  end

  // Ready
  // beat_ready_o must leave a flop to meet the unit arrival, so the flop is loaded with the
  // value the ready expression takes in the next cycle. Every edge that loads beat_ready_q also
  // sets enable_q, because the two share rst_ni, so enable_q is left out.
  logic write_slot_d;
  logic [1:0] write_beat_d;
  logic dropping_d;
  logic write_allowed_d;
  logic beat_ready_d;

  assign write_slot_d = receive_active_d ? receive_slot_d : next_slot_d;
  assign write_beat_d = receive_active_d ? receive_beat_d : 2'd0;
  assign dropping_d = stalled_d || (receive_active_d && receive_drop_d);

  assign write_allowed_d = !slot_ready_d[write_slot_d]
      || (slot_sent_d[write_slot_d] > write_beat_d);
  assign beat_ready_d = dropping_d || write_allowed_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      receive_active_q <= 1'b0;
      receive_beat_q <= '0;
      receive_slot_q <= 1'b0;
      next_slot_q <= 1'b0;
      receive_drop_q <= 1'b0;
      receive_sync_q <= 1'b0;
      idle_receive_q <= 1'b1;
      beat_ready_q <= 1'b0;
      context_load_q <= 1'b0;
      context_forward_q <= 1'b0;
      verdict_q <= 1'b0;
      context_valid_q <= '0;
      lost_gap_valid_q <= 1'b0;
      lost_gap_q <= '0;
    end else begin
      enable_q <= 1'b1;
      beat_ready_q <= beat_ready_d;
      idle_receive_q <= stalled_d || (!receive_active_d && !verdict_d);

      // Receive
      context_load_q <= cell_start;
      context_forward_q <= cell_start && context_write && (verdict_index == read_index);
      receive_active_q <= receive_active_d;
      receive_beat_q <= receive_beat_d;
      receive_slot_q <= receive_slot_d;
      next_slot_q <= next_slot_d;
      receive_drop_q <= receive_drop_d;
      verdict_q <= verdict_d;
      if (cell_start) begin
        receive_sync_q <= 1'b0;
      end else if (beat_take && receive_beat_q == 2'd1) begin
        receive_sync_q <= beat_side_i[SIDE_SYNC_BIT];
      end

      // Sequence
      if (context_write) begin
        context_valid_q[verdict_index] <= 1'b1;
      end
      lost_gap_valid_q <= (sequence_checked && context_known && stamp_ahead) || sync_ahead;
      lost_gap_q <= stamp_distance;
    end
  end

  // Line stage
  always_ff @(posedge clk_i or negedge keep_rst_ni) begin
    if (!keep_rst_ni) begin
      older_q <= 1'b0;
      line_q <= 1'b0;
      idle_slots_q <= 1'b1;
      for (int s = 0; s < SLOTS; s++) begin
        slot_ready_q[s] <= 1'b0;
        slot_sent_q[s]  <= '0;
      end
      stall_timer_q <= '0;
      stalled_q <= 1'b0;
      stalled_port_q <= 1'b0;
    end else begin
      // Transmit
      line_q <= m_axis_tvalid_o && !send_last;
      for (int s = 0; s < SLOTS; s++) begin
        slot_ready_q[s] <= slot_ready_d[s];
        slot_sent_q[s]  <= slot_sent_d[s];
      end
      idle_slots_q <= stalled_d || (!slot_ready_d[0] && !slot_ready_d[1]);
      if (commit) begin
        older_q <= slot_ready_q[!verdict_slot_q] && !(send_last && (send_slot != verdict_slot_q))
            ? !verdict_slot_q : verdict_slot_q;
      end

      // Stall
      stalled_q <= stalled_d;
      if (m_axis_tready_i) begin
        stalled_port_q <= 1'b0;
      end else if (stall_declare) begin
        stalled_port_q <= 1'b1;
      end
      if (!m_axis_tvalid_o || m_axis_tready_i) begin
        stall_timer_q <= '0;
      end else if ((phase_i == '0) && (stall_timer_q != '1)) begin
        stall_timer_q <= stall_timer_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- DATAPATH
  always_ff @(posedge clk_i) begin
    if (beat_take) begin
      receive_crc_q <= crc_step;
      if (cell_start) begin
        receive_tag_q <= beat_tag;
        misroute_q <= (beat_tag.dest_om != MOD_W'(port_index_i >> LPORT_BITS))
            || !beat_tag.dest_ports[LPORT_W'(port_index_i[LPORT_BITS-1:0])];
      end
      if (!dropping) begin
        slot_beats_q[write_slot][write_beat] <= beat_data_i;
      end
    end
    context_forward_data_q <= context_wdata;
    if (context_load_q) begin
      context_q <= context_forward_q ? context_forward_data_q : context_rdata;
    end
    if (beat_take && (receive_beat_q == 2'd3)) begin
      verdict_slot_q <= receive_slot_q;
      verdict_drop_q <= dropping;
      verdict_misroute_q <= misroute_q;
      verdict_sync_q <= receive_sync_q;
      verdict_tag_q <= receive_tag_q;
      verdict_crc_q <= crc_step;
      verdict_expected_q <= beat_side_i[CRC_W-1:0];
      verdict_context_q <= context_load_q ? (context_forward_q ? context_forward_data_q :
                                              context_rdata) : context_q;
    end
    if (commit) begin
      slot_user_q[verdict_slot_q] <= verdict_user;
    end
  end

  // The port copy is loaded by its own set and clear terms, not from stalled_d, so synthesis
  // keeps it apart from the heavily loaded stalled_q and the output leaves a flop alone.
  assign stalled_o = stalled_port_q;

  // A stalled port drops what reaches it, so only the cells in its slots can stay. The output is
  // one gate after two flops to meet the unit arrival. The receive half is on rst_ni, because an
  // OM reset clears receive_active_q and verdict_q as it falls and idle_o must follow in the
  // same cycle.
  assign idle_o = idle_receive_q && idle_slots_q;

  // ---------------------------------------------------------------- COUNTERS
  logic [COUNTERS-1:0] counter_inc;
  logic [COUNTER_W-1:0] counter_step[COUNTERS];
  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_value;
  logic [5:0] reg_index;
  logic reg_hit;
  logic reg_counter;

  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_SENT] = send_last;
    counter_inc[CNT_CRC] = verdict_q && !crc_good;
    counter_inc[CNT_MISROUTE] = verdict_q && crc_good && verdict_misroute_q;
    counter_inc[CNT_LOST] = lost_gap_valid_q;
    counter_inc[CNT_REORDERED] = sequence_checked && context_known && stamp_behind;
    counter_inc[CNT_STALL_DROP] = cell_good && verdict_drop_q;
    counter_inc[CNT_STALL_EVENT] = stall_declare;
    for (int c = 0; c < COUNTERS; c++) begin
      counter_step[c] = COUNTER_W'(counter_inc[c]);
    end
    counter_step[CNT_LOST] = lost_gap_valid_q ? COUNTER_W'(lost_gap_q) : '0;
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .WIDTH (COUNTER_W),
        .STEP_W(COUNTER_W)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(counter_clear[c]),
        .step_i (counter_step[c]),
        .value_o(counter_value[c])
    );
  end

  // ---------------------------------------------------------------- REGISTER RESPONSE
  // Offsets 0x00 to 0x18 are counters, 0x1C is the status word
  assign reg_index = reg_req_i.addr[7:2];
  assign reg_counter = 32'(reg_index) < COUNTERS;
  assign reg_hit = (reg_req_i.addr[15:8] == '0) && (reg_req_i.addr[1:0] == '0)
      && (32'(reg_index) <= COUNTERS);

  rsf_reg_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (COUNTERS)
  ) u_reg_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .counter_hit_i  (reg_hit && reg_counter),
      .counter_index_i(32'(reg_index)),
      .counter_value_i(counter_value),
      .status_hit_i   (reg_hit && !reg_counter),
      .status_data_i  (32'(stalled_q)),
      .counter_clear_o(counter_clear),
      .reg_rsp_o      (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  // The line holds through an OM reset, so these checks stop only in the fabric reset.
  a_axis_valid_held :
  assert property (disable iff (!keep_rst_ni) m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o);
  a_axis_beat_held :
  assert property (disable iff (!keep_rst_ni) m_axis_tvalid_o && !m_axis_tready_i |=> $stable(
      {m_axis_tdata_o, m_axis_tlast_o, m_axis_tuser_o}
  ));
  a_no_transfer_in_reset :
  assert property (!enable_q |-> !beat_ready_o);
  a_no_new_cell_in_reset :
  assert property (disable iff (!keep_rst_ni)
      (!m_axis_tvalid_o || send_last) ##1 !enable_q |-> !m_axis_tvalid_o);
  a_beat_last_on_beat_three :
  assert property (beat_take |-> beat_last_i == (write_beat == 2'd3));
  a_commit_slot_idle :
  assert property (commit |-> !slot_ready_q[verdict_slot_q]);
  a_no_overwrite_unsent :
  assert property (beat_take && !dropping && slot_ready_q[write_slot] |->
                                           slot_sent_q[write_slot] > write_beat);
  a_stalled_drops :
  assert property (stalled_q |-> beat_ready_o || !enable_q);

  // In an OM reset a slot is freed only by its last beat leaving
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot_kept
    a_slot_kept_in_reset :
    assert property (disable iff (!keep_rst_ni)
        !enable_q && slot_ready_q[s] && !(send_last && (send_slot == 1'(s))) |=> slot_ready_q[s]);
  end

  // Registered outputs against their expressions
  logic idle_expected;

  assign idle_expected = stalled_q || (!receive_active_q && !verdict_q && !slot_ready_q[0]
      && !slot_ready_q[1]);

  a_beat_ready_registered :
  assert property (disable iff (!keep_rst_ni) beat_ready_o == beat_ready);
  a_stalled_port :
  assert property (disable iff (!keep_rst_ni) stalled_port_q == stalled_q);
  a_idle_registered :
  assert property (disable iff (!keep_rst_ni) idle_o == idle_expected);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
