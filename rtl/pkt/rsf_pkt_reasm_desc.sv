// Descriptor stage of reassembly: the context table decides each descriptor.
module rsf_pkt_reasm_desc
  import rsf_pkg::*;
  import rsf_pkt_reasm_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  type         context_t = logic,
    parameter  type         list_t    = logic,
    localparam int unsigned ADDR_W    = $clog2(CFG.ob_cells)
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic          [                1:0] phase_i,
    input  logic                                enable_i,
    input  logic                                desc_valid_i,
    output logic                                desc_ready_o,
    input  rsf_pkt_desc_t                       desc_i,
    // context read and state
    input  context_t                            context_rdata_i,
    input  logic          [       CONTEXTS-1:0] context_valid_i,
    input  logic          [       CONTEXTS-1:0] sequence_valid_i,
    input  logic          [         TIME_W-1:0] now_i,
    input  logic          [      PARTIAL_W-1:0] partial_i,
    input  logic          [      PARTIAL_W-1:0] partial_max_i,
    // descriptor taken
    output logic                                desc_take_o,
    output logic          [CONTEXT_INDEX_W-1:0] desc_context_o,
    output logic          [CONTEXT_INDEX_W-1:0] desc_context_q_o,
    output logic          [         ADDR_W-1:0] desc_addr_q_o,
    // writes of the decision, phases 2 and 3
    output logic                                step_o,
    output context_t                            step_context_o,
    output logic                                step_valid_o,
    output logic                                step_link_o,
    output logic                                step_release_old_o,
    output target_e                             step_target_o,
    output list_t                               step_chain_o,
    output list_t                               step_old_o,
    output logic                                step_class_o,
    output logic                                step_partial_add_o,
    output logic                                step_partial_remove_o,
    output logic          [ PACKET_COUNT_W-1:0] step_partial_count_o,
    output logic                                step_sequence_o,
    // counter events, in the decision cycle
    output logic          [                1:0] missing_o,
    output logic                                duplicate_o,
    output logic                                index_o,
    output logic                                error_o,
    output logic                                partial_o,
    output logic          [          SEQ_W-1:0] lost_o,
    output logic                                reordered_o
);

  localparam int unsigned MAX_CELLS_PER_PACKET = pkt_max_cells(CFG);
  localparam int unsigned LIST_COUNT_W = ADDR_W + 1;
  localparam logic [SEQ_W-1:0] BEHIND = SEQ_W'(1) << (SEQ_W - 1);
  localparam int unsigned SEG_FIELDS_W = 33;  // header bits 64:32
  // A sync marker row holds idle data, so its header bits 64:32 give these segment fields,
  // which no segmenter cell has (last_bytes is zero without last).
  localparam logic [SEG_FIELDS_W-1:0] MARKER_FIELDS = IDLE_DATA[32+:SEG_FIELDS_W];

  // TAKE
  // Phase 0 takes a descriptor and reads its context, phase 1 decides, phase 2 writes the
  // context and the first link, phase 3 the second link.
  logic desc_take;
  logic desc_q;
  logic desc_marker_q;
  rsf_pkt_desc_t desc_data_q;
  logic [CONTEXT_INDEX_W-1:0] desc_context;
  logic [CONTEXT_INDEX_W-1:0] desc_context_q;
  logic desc_ready;
  logic desc_ready_q;

  assign desc_ready = enable_i && (phase_i == 2'd0);
  assign desc_take = desc_valid_i && desc_ready;
  assign desc_context = {desc_i.tag.cls, desc_i.tag.src_port};

  function automatic logic is_marker(logic error, logic [SEG_FIELDS_W-1:0] fields);
    return !error && (fields == MARKER_FIELDS);
  endfunction

  // DECISION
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
  assign known = context_valid_i[desc_context_q];
  assign current = context_rdata_i;
  assign is_open = known && (current.state == CONTEXT_OPEN);
  assign is_drop = known && (current.state == CONTEXT_DROP);
  assign same_packet = current.packet == seg.packet;
  assign cell_error = desc_data_q.error || seg.aborted;
  assign cell_bad = (32'(seg.index) >= MAX_CELLS_PER_PACKET)
      || (seg.last && ((seg.last_bytes == '0) || (seg.last_bytes > 7'(CELL_PAYLOAD_BYTES))))
      || (seg.last && (seg.index == '0) && (seg.last_bytes < 7'(PKT_MIN_BYTES)));
  assign at_partial_max = partial_i >= partial_max_i;

  // Unicast stamps are checked as at the cell variant's egress port. A marker carries the stamp
  // of the next cell, so it only moves a known context forward to that stamp.
  logic marker_ahead;

  assign sequence_checked = !desc_data_q.error && !desc_data_q.tag.mcast && !desc_marker_q;
  assign marker_ahead = desc_marker_q && !desc_data_q.tag.mcast && sequence_known
      && stamp_distance != '0 && stamp_distance < BEHIND;
  assign sequence_known = sequence_valid_i[desc_context_q]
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
    decided.time_unit = now_i;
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

  // REGISTERED DECISION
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
      desc_ready_q <= 1'b0;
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
      desc_ready_q <= (phase_i == 2'd3) && !desc_ready_q;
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

  // The phase input is too late to pass through logic to an output, so the ready leaves a flop
  // set in phase 3. The enable is left out because every edge that loads the flop also sets it.
  // The flop's own term never changes its value and keeps it apart from the sweep's phase flop.
  assign desc_ready_o = desc_ready_q;

  assign desc_take_o = desc_take;
  assign desc_context_o = desc_context;
  assign desc_context_q_o = desc_context_q;
  assign desc_addr_q_o = ADDR_W'(desc_data_q.addr);
  assign step_o = step_q;
  assign step_context_o = step_context_q;
  assign step_valid_o = step_valid_q;
  assign step_link_o = step_link_q;
  assign step_release_old_o = step_release_old_q;
  assign step_target_o = step_target_q;
  assign step_chain_o = step_chain_q;
  assign step_old_o = step_old_q;
  assign step_class_o = step_class_q;
  assign step_partial_add_o = step_partial_add_q;
  assign step_partial_remove_o = step_partial_remove_q;
  assign step_partial_count_o = step_partial_count_q;
  assign step_sequence_o = step_sequence_q;

  assign missing_o = desc_q ? event_missing : 2'd0;
  assign duplicate_o = desc_q && event_duplicate;
  assign index_o = desc_q && event_index;
  assign error_o = desc_q && event_error;
  assign partial_o = desc_q && event_partial;
  assign lost_o = desc_q ? event_lost : '0;
  assign reordered_o = desc_q && event_reordered;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_descriptor_a_slot :
  assert property (desc_take |-> phase_i == 2'd0);
  a_decide_in_phase_1 :
  assert property (desc_q |-> phase_i == 2'd1);
  a_desc_ready_registered :
  assert property (desc_ready_o == desc_ready);
  a_open_within_limit :
  assert property (step_q && phase_i == 2'd2 && step_valid_q && step_context_q.state == CONTEXT_OPEN
      |-> 32'(step_context_q.count) < MAX_CELLS_PER_PACKET);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
