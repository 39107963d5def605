// Egress packet reassembly: contexts per source and class over cells held in the output buffer.
module rsf_pkt_reassembly
  import rsf_pkg::*;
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
  localparam int unsigned CONTEXTS = NUM_CLASSES * MAX_PORTS;
  localparam int unsigned CONTEXT_INDEX_W = $clog2(CONTEXTS);
  localparam int unsigned MAX_CELLS_PER_PACKET = pkt_max_cells(CFG);
  localparam int unsigned PACKET_COUNT_W = PKT_INDEX_W;
  localparam int unsigned LIST_COUNT_W = ADDR_W + 1;
  localparam int unsigned PARTIAL_W = 12;
  localparam int unsigned TIME_W = 16;
  localparam int unsigned SLOT_COUNT_W = TIME_W + 4;  // time in units of 16 slots
  localparam int unsigned COUNTERS = 10;
  localparam logic [SEQ_W-1:0] BEHIND = SEQ_W'(1) << (SEQ_W - 1);
  localparam int unsigned SEG_FIELDS_W = 33;  // header bits 64:32
  // A sync marker row holds idle data, so its header bits 64:32 give these segment fields,
  // which no segmenter cell has (last_bytes is zero without last).
  localparam logic [SEG_FIELDS_W-1:0] MARKER_FIELDS = IDLE_DATA[32+:SEG_FIELDS_W];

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

  typedef enum logic {
    CONTEXT_OPEN,
    CONTEXT_DROP
  } context_state_e;  // an idle context has its valid bit clear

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
    logic [ADDR_W-1:0] addr;
    logic              packet_end;  // set on the last cell of a packet in a send list
  } link_t;

  typedef struct packed {
    logic [ADDR_W-1:0]       head;
    logic [ADDR_W-1:0]       tail;
    logic [LIST_COUNT_W-1:0] count;
  } list_t;

  typedef enum logic [1:0] {
    TARGET_NONE,
    TARGET_SEND,
    TARGET_RELEASE
  } target_e;

  localparam int unsigned LIST_SEND0 = 0;
  localparam int unsigned LIST_RELEASE = 2;
  localparam int unsigned LISTS = 3;

  // ---------------------------------------------------------------- STATE
  logic enable_q;
  logic [SLOT_COUNT_W-1:0] slot_count_q;
  logic [TIME_W-1:0] now;
  logic [CONTEXTS-1:0] context_valid_q;
  logic [CONTEXTS-1:0] sequence_valid_q;
  logic [PARTIAL_W-1:0] partial_q;
  list_t list_q[LISTS];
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

  // ---------------------------------------------------------------- RAMS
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

  logic link_re;
  logic [ADDR_W-1:0] link_raddr;
  link_t link_rdata;
  logic link_we;
  logic [ADDR_W-1:0] link_waddr;
  link_t link_wdata;

  rsf_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(CFG.ob_cells)
  ) u_links (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata)
  );

  // ---------------------------------------------------------------- DESCRIPTOR STEP
  // Phase 0 takes a descriptor and reads its context, phase 1 decides, phase 2 writes the
  // context and the first link, phase 3 the second link.
  logic desc_take;
  logic desc_q;
  logic desc_marker_q;
  rsf_pkt_desc_t desc_data_q;
  logic [CONTEXT_INDEX_W-1:0] desc_context;
  logic [CONTEXT_INDEX_W-1:0] desc_context_q;

  assign desc_ready_o = enable_q && (phase_i == 2'd0);
  assign desc_take = desc_valid_i && desc_ready_o;
  assign desc_context = {desc_i.tag.cls, desc_i.tag.src_port};

  function automatic logic is_marker(logic error, logic [SEG_FIELDS_W-1:0] fields);
    return !error && (fields == MARKER_FIELDS);
  endfunction

  // Decision
  // The unused bits of the segment fields are zero.
  // verilator lint_off UNUSEDSIGNAL
  rsf_seg_info_t seg;
  // verilator lint_on UNUSEDSIGNAL
  context_t current;
  logic known;
  logic is_open;
  logic is_drop;
  logic same_packet;
  logic cell_error;
  logic cell_bad;
  logic [ADDR_W-1:0] cell_addr;
  logic at_partial_max;

  context_t decided;
  logic decided_valid;
  logic decided_link;  // first write links the cell after the open packet's tail
  logic decided_release_old;  // first write releases the open packet alone
  target_e decided_target;  // second write appends a chain to a list
  list_t decided_chain;
  logic [1:0] event_missing;
  logic event_duplicate;
  logic event_index;
  logic event_error;
  logic event_partial;
  logic sequence_checked;
  logic sequence_known;
  logic [SEQ_W-1:0] stamp_distance;
  logic [SEQ_W-1:0] event_lost;
  logic event_reordered;
  logic partial_add;
  logic partial_remove;

  assign seg = desc_data_q.seg;
  assign cell_addr = ADDR_W'(desc_data_q.addr);
  assign known = context_valid_q[desc_context_q];
  assign current = context_rdata;
  assign is_open = known && (current.state == CONTEXT_OPEN);
  assign is_drop = known && (current.state == CONTEXT_DROP);
  assign same_packet = current.packet == seg.packet;
  assign cell_error = desc_data_q.error || seg.aborted;
  assign cell_bad = (32'(seg.index) >= MAX_CELLS_PER_PACKET)
      || (seg.last && ((seg.last_bytes == '0) || (seg.last_bytes > 7'(CELL_PAYLOAD_BYTES))))
      || (seg.last && (seg.index == '0) && (seg.last_bytes < 7'(PKT_MIN_BYTES)));
  assign at_partial_max = partial_q >= partial_max_q;

  // Unicast stamps are checked as at the cell variant's egress port. A marker carries the stamp
  // of the next cell, so it only moves a known context forward to that stamp.
  logic marker_ahead;

  assign sequence_checked = !desc_data_q.error && !desc_data_q.tag.mcast && !desc_marker_q;
  assign marker_ahead = desc_marker_q && !desc_data_q.tag.mcast && sequence_known
      && stamp_distance != '0 && stamp_distance < BEHIND;
  assign sequence_known = sequence_valid_q[desc_context_q]
      && (current.epoch == desc_data_q.tag.epoch);
  assign stamp_distance = desc_data_q.tag.seq - current.expected;

  always_comb begin
    event_lost = '0;
    event_reordered = 1'b0;
    if (sequence_checked && sequence_known && stamp_distance != '0) begin
      event_lost = (stamp_distance < BEHIND) ? stamp_distance : '0;
      event_reordered = stamp_distance >= BEHIND;
    end
    if (marker_ahead) begin
      event_lost = stamp_distance;
    end
  end

  always_comb begin
    decided = current;
    decided.time_unit = now;
    if (sequence_checked && !(sequence_known && stamp_distance >= BEHIND)) begin
      decided.expected = desc_data_q.tag.seq + 1'b1;
      decided.epoch = desc_data_q.tag.epoch;
    end
    decided_valid = 1'b0;
    decided_link = 1'b0;
    decided_release_old = 1'b0;
    decided_target = TARGET_NONE;
    decided_chain = '{head: cell_addr, tail: cell_addr, count: LIST_COUNT_W'(1)};
    event_missing = '0;
    event_duplicate = 1'b0;
    event_index = 1'b0;
    event_error = 1'b0;
    event_partial = 1'b0;
    partial_add = 1'b0;
    partial_remove = 1'b0;

    if (desc_marker_q) begin
      // A marker is released and leaves the context table alone.
      decided.time_unit = current.time_unit;
      decided.expected = marker_ahead ? desc_data_q.tag.seq : current.expected;
      decided.epoch = current.epoch;
      decided_target = TARGET_RELEASE;
      decided_valid = known;
    end else if (is_drop && same_packet) begin
      decided_target = TARGET_RELEASE;
      decided_valid  = !seg.last;
    end else if (is_open && same_packet && !cell_error && !cell_bad) begin
      decided_link = 1'b1;
      decided_chain.head = current.head;
      decided_chain.count = LIST_COUNT_W'(current.count) + 1'b1;
      if (seg.index == current.next_index) begin
        if (seg.last) begin
          decided_target = TARGET_SEND;
          partial_remove = 1'b1;
        end else if (at_partial_max) begin
          decided_target = TARGET_RELEASE;
          partial_remove = 1'b1;
          event_partial  = 1'b1;
          decided_valid  = 1'b1;
          decided.state  = CONTEXT_DROP;
        end else begin
          partial_add = 1'b1;
          decided_valid = 1'b1;
          decided.next_index = current.next_index + 1'b1;
          decided.tail = cell_addr;
          decided.count = current.count + 1'b1;
        end
      end else begin
        decided_target  = TARGET_RELEASE;
        partial_remove  = 1'b1;
        event_duplicate = seg.index < current.next_index;
        event_missing   = {1'b0, seg.index > current.next_index};
        decided_valid   = !seg.last;
        decided.state   = CONTEXT_DROP;
      end
    end else begin
      // The cell is handled as in idle. An open packet of another number has lost its tail, and
      // one of the same number goes with a cell that is flagged or bad.
      if (is_open) begin
        event_missing  = {1'b0, !same_packet};
        partial_remove = 1'b1;
      end
      decided.packet = seg.packet;
      if (!cell_error && !cell_bad && seg.index == '0 && seg.last) begin
        decided_release_old = is_open;
        decided_target = TARGET_SEND;
      end else if (!cell_error && !cell_bad && seg.index == '0 && !at_partial_max) begin
        decided_release_old = is_open;
        partial_add = 1'b1;
        decided_valid = 1'b1;
        decided.state = CONTEXT_OPEN;
        decided.next_index = PKT_INDEX_W'(1);
        decided.head = cell_addr;
        decided.tail = cell_addr;
        decided.count = PACKET_COUNT_W'(1);
      end else begin
        event_error = cell_error;
        event_index = !cell_error && cell_bad;
        event_partial = !cell_error && !cell_bad && seg.index == '0;
        event_missing = event_missing + 2'(!cell_error && !cell_bad && seg.index != '0);
        decided_target = TARGET_RELEASE;
        if (is_open) begin
          decided_link = 1'b1;
          decided_chain.head = current.head;
          decided_chain.count = LIST_COUNT_W'(current.count) + 1'b1;
        end
        decided_valid = !seg.last;
        decided.state = CONTEXT_DROP;
      end
    end
  end

  // Registered decision for the writes
  logic step_q;
  context_t step_context_q;
  logic step_valid_q;
  logic step_link_q;
  logic step_release_old_q;
  target_e step_target_q;
  list_t step_chain_q;
  list_t step_old_q;  // the open packet as it was read
  logic step_class_q;
  logic step_partial_add_q;
  logic step_partial_remove_q;
  logic [PACKET_COUNT_W-1:0] step_partial_count_q;
  logic step_sequence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_q <= 1'b0;
      desc_marker_q <= 1'b0;
      desc_data_q <= '0;
      desc_context_q <= '0;
      step_q <= 1'b0;
      step_context_q <= '0;
      step_valid_q <= 1'b0;
      step_link_q <= 1'b0;
      step_release_old_q <= 1'b0;
      step_target_q <= TARGET_NONE;
      step_chain_q <= '0;
      step_old_q <= '0;
      step_class_q <= 1'b0;
      step_partial_add_q <= 1'b0;
      step_partial_remove_q <= 1'b0;
      step_partial_count_q <= '0;
      step_sequence_q <= 1'b0;
    end else begin
      desc_q <= desc_take;
      if (desc_take) begin
        desc_marker_q <= is_marker(desc_i.error, desc_i.seg[SEG_FIELDS_W-1:0]);
        desc_data_q <= desc_i;
        desc_context_q <= desc_context;
      end
      step_q <= desc_q || (step_q && phase_i == 2'd2);  // phases 2 and 3
      if (desc_q) begin
        step_context_q <= decided;
        step_valid_q <= decided_valid;
        step_link_q <= decided_link;
        step_release_old_q <= decided_release_old;
        step_target_q <= decided_target;
        step_chain_q <= decided_chain;
        step_old_q <= '{
            head: current.head,
            tail: current.tail,
            count: LIST_COUNT_W'(current.count)
        };
        step_class_q <= desc_data_q.tag.cls;
        step_partial_add_q <= partial_add;
        step_partial_remove_q <= partial_remove;
        step_partial_count_q <= current.count;
        step_sequence_q <= sequence_checked;
      end
    end
  end

  // ---------------------------------------------------------------- TIMEOUT SWEEP
  // Phase 3 reads one context a slot, phase 0 judges it, phase 1 releases the cells of an open
  // one and leaves it dropping, or clears a dropping one. A context that took a descriptor in the
  // same slot is left alone.
  logic [CONTEXT_INDEX_W-1:0] sweep_index_q;
  logic sweep_read_q;
  logic sweep_expire_q;
  logic sweep_release_q;
  list_t sweep_chain_q;
  logic [PACKET_COUNT_W-1:0] sweep_count_q;
  context_t sweep_context_q;
  context_t sweep_dropping;
  logic sweep_expired;
  logic [TIME_W-1:0] sweep_age;

  assign sweep_age = now - context_rdata.time_unit;
  assign sweep_expired = sweep_read_q && context_valid_q[sweep_index_q] && (timeout_q != '0)
      && (sweep_age > timeout_q) && !(desc_take && (desc_context == sweep_index_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q <= '0;
      sweep_read_q <= 1'b0;
      sweep_expire_q <= 1'b0;
      sweep_release_q <= 1'b0;
      sweep_chain_q <= '0;
      sweep_count_q <= '0;
      sweep_context_q <= '0;
    end else begin
      sweep_read_q   <= phase_i == 2'd3;
      sweep_expire_q <= sweep_expired;
      if (sweep_read_q) begin
        sweep_release_q <= sweep_expired && (context_rdata.state == CONTEXT_OPEN);
        sweep_chain_q <= '{
            head: context_rdata.head,
            tail: context_rdata.tail,
            count: LIST_COUNT_W'(context_rdata.count)
        };
        sweep_count_q <= context_rdata.count;
        sweep_context_q <= context_rdata;
      end
      if (sweep_expire_q) begin
        sweep_release_q <= 1'b0;
      end
      if (phase_i == 2'd1) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
    end
  end

  // A timed-out packet leaves its context dropping, so its late cells are released without a
  // second count.
  always_comb begin
    sweep_dropping = sweep_context_q;
    sweep_dropping.state = CONTEXT_DROP;
    sweep_dropping.time_unit = now;
  end

  // ---------------------------------------------------------------- RAM PORTS
  logic walk_read_phase;
  logic release_read_phase;
  logic [ADDR_W-1:0] walk_head;
  logic walk_class;
  logic walk_class_q;
  logic walk_active_q;

  assign release_read_phase = phase_i == 2'd0;
  assign walk_read_phase = phase_i == 2'd1;
  assign walk_class = walk_active_q ? walk_class_q : (list_q[LIST_SEND0].count == '0);
  assign walk_head = list_q[32'(walk_class)].head;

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

    link_re = release_read_phase || walk_read_phase;
    link_raddr = release_read_phase ? list_q[LIST_RELEASE].head : walk_head;
  end

  // Link writes: the sweep's release in phase 1, the first write in phase 2, the second in 3.
  // An append onto an empty list sets its head instead of writing a link.
  int unsigned append_list;
  logic append;
  list_t append_chain;
  logic release_pop;
  logic [LIST_COUNT_W-1:0] append_base;

  always_comb begin
    append = 1'b0;
    append_list = LIST_RELEASE;
    append_chain = step_chain_q;
    link_we = 1'b0;
    link_waddr = step_old_q.tail;
    link_wdata = '{addr: ADDR_W'(desc_data_q.addr), packet_end: 1'b0};

    if (phase_i == 2'd1 && sweep_release_q) begin
      append = 1'b1;
      append_chain = sweep_chain_q;
    end else if (phase_i == 2'd2 && step_q && step_link_q) begin
      link_we = 1'b1;
    end else if (phase_i == 2'd2 && step_q && step_release_old_q) begin
      append = 1'b1;
      append_chain = step_old_q;
    end else if (phase_i == 2'd3 && step_q && step_target_q != TARGET_NONE) begin
      append = 1'b1;
      append_list = (step_target_q == TARGET_SEND) ? 32'(step_class_q) : LIST_RELEASE;
    end

    append_base = list_q[append_list].count - LIST_COUNT_W'(release_pop && append_list == LIST_RELEASE);
    if (append && append_base != '0) begin
      link_we = 1'b1;
      link_waddr = list_q[append_list].tail;
      link_wdata = '{addr: append_chain.head, packet_end: 1'b1};
    end
  end

  // ---------------------------------------------------------------- WALKERS
  logic read_valid_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic release_valid_q;
  logic [ADDR_W-1:0] release_addr_q;
  logic walk_pop;
  logic walk_end;
  logic request_room;

  assign release_pop = (phase_i == 2'd1) && (list_q[LIST_RELEASE].count != '0)
      && (!release_valid_q || release_ready_i);
  assign walk_pop = (phase_i == 2'd2) && (list_q[32'(walk_class_q)].count != '0)
      && (!read_valid_q || read_ready_i) && request_room;
  assign walk_end = (list_q[32'(walk_class_q)].count == LIST_COUNT_W'(1)) || link_rdata.packet_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_addr_q <= '0;
      release_valid_q <= 1'b0;
      release_addr_q <= '0;
      walk_class_q <= 1'b0;
      walk_active_q <= 1'b0;
      for (int l = 0; l < LISTS; l++) begin
        list_q[l] <= '0;
      end
      context_valid_q <= '0;
      sequence_valid_q <= '0;
      partial_q <= '0;
    end else begin
      if (read_ready_i) begin
        read_valid_q <= 1'b0;
      end
      if (release_ready_i) begin
        release_valid_q <= 1'b0;
      end
      if (walk_read_phase) begin
        walk_class_q <= walk_class;
      end

      if (release_pop) begin
        release_valid_q <= 1'b1;
        release_addr_q <= list_q[LIST_RELEASE].head;
        list_q[LIST_RELEASE].count <= list_q[LIST_RELEASE].count - 1'b1;
        list_q[LIST_RELEASE].head <= link_rdata.addr;
      end

      if (walk_pop) begin
        read_valid_q <= 1'b1;
        read_addr_q <= list_q[32'(walk_class_q)].head;
        list_q[32'(walk_class_q)].count <= list_q[32'(walk_class_q)].count - 1'b1;
        list_q[32'(walk_class_q)].head <= link_rdata.addr;
        walk_active_q <= !walk_end;
      end

      if (append) begin
        if (append_base == '0) begin
          list_q[append_list].head <= append_chain.head;
        end
        list_q[append_list].tail  <= append_chain.tail;
        list_q[append_list].count <= append_base + append_chain.count;
      end

      // Contexts and the partial count
      if (phase_i == 2'd2 && step_q) begin
        context_valid_q[desc_context_q] <= step_valid_q;
        if (step_sequence_q) begin
          sequence_valid_q[desc_context_q] <= 1'b1;
        end
        partial_q <= partial_q + PARTIAL_W'(step_partial_add_q)
            - (step_partial_remove_q ? PARTIAL_W'(step_partial_count_q) : '0);
      end
      if (phase_i == 2'd1 && sweep_expire_q) begin
        context_valid_q[sweep_index_q] <= sweep_release_q;
        if (sweep_release_q) begin
          partial_q <= partial_q - PARTIAL_W'(sweep_count_q);
        end
      end
    end
  end

  assign read_valid_o = read_valid_q;
  assign read_addr_o = CELL_ADDR_W'(read_addr_q);
  assign release_valid_o = release_valid_q;
  assign release_addr_o = CELL_ADDR_W'(release_addr_q);

  // ---------------------------------------------------------------- SEND
  logic packet_sent;
  logic packet_aborted;
  logic error_discard;
  logic stall_discard;
  logic stall_declared;

  rsf_pkt_send #(
      .CFG(CFG)
  ) u_send (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .port_index_i    (port_index_i),
      .phase_i         (phase_i),
      .ctrl_i          (ctrl_i),
      .request_i       (walk_pop),
      .request_first_i (!walk_active_q),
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
    counter_step[CNT_MISSING] = desc_q ? event_missing : 2'd0;
    counter_step[CNT_DUPLICATE] = 2'(desc_q && event_duplicate);
    counter_step[CNT_INDEX] = 2'(desc_q && event_index);
    counter_step[CNT_ERROR] = 2'(desc_q && event_error) + 2'(error_discard);
    counter_step[CNT_TIMEOUT] = 2'((phase_i == 2'd1) && sweep_release_q && sweep_expire_q);
    counter_step[CNT_PARTIAL] = 2'(desc_q && event_partial);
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
      .lost_i       (desc_q ? event_lost : '0),
      .reordered_i  (desc_q && event_reordered),
      .stalled_i    (stalled_o),
      .partial_i    (partial_q),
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
  default disable iff (!rst_ni); a_one_descriptor_a_slot :
  assert property (desc_take |-> phase_i == 2'd0);
  a_read_held :
  assert property (read_valid_o && !read_ready_i |=> read_valid_o && $stable(read_addr_o));
  a_release_held :
  assert property (release_valid_o && !release_ready_i |=> release_valid_o && $stable(
      release_addr_o
  ));
  a_partial_no_underflow :
  assert property (step_q && phase_i == 2'd2 && step_partial_remove_q |->
      partial_q >= PARTIAL_W'(step_partial_count_q));
  a_open_within_limit :
  assert property (context_we && step_valid_q && context_wdata.state == CONTEXT_OPEN |->
      32'(context_wdata.count) < MAX_CELLS_PER_PACKET);
  a_list_within_buffer :
  assert property (32'(list_q[LIST_RELEASE].count) <= CFG.ob_cells);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
