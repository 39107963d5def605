// Ingress packet segmenter: packets of 128-bit beats into cells with segment fields.
module rsf_pkt_segmenter
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic     [    PKT_BEAT_W-1:0] s_axis_tdata_i,
    input  logic     [    PKT_KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                          s_axis_tvalid_i,
    input  logic                          s_axis_tlast_i,
    input  logic     [       GROUP_W-1:0] s_axis_tdest_i,
    input  logic     [PKT_TUSER_IN_W-1:0] s_axis_tuser_i,
    output logic                          s_axis_tready_o,
    output logic     [        BEAT_W-1:0] cell_tdata_o,
    output logic                          cell_tvalid_o,
    output logic                          cell_tlast_o,
    input  logic                          cell_tready_base_i,
    input  logic                          cell_tready_bypass_i,
    input  logic                          cell_take_i,
    input  logic                          im_reset_i,
    // A register write clears whatever its data.
    // verilator lint_off UNUSEDSIGNAL
    input  reg_req_t                      reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t                      reg_rsp_o
);

  localparam int unsigned P = num_ports(CFG);
  localparam int unsigned MAX_BEATS = pkt_max_bytes(CFG) / PKT_KEEP_W;
  localparam int unsigned PACKET_BEATS_W = $clog2(MAX_BEATS + 2);
  localparam int unsigned CELL_PKT_BEATS = CELL_PAYLOAD_BYTES / PKT_KEEP_W;  // 7
  localparam int unsigned FILL_W = $clog2(CELL_PKT_BEATS + 1);
  localparam int unsigned KEEP_COUNT_W = $clog2(PKT_KEEP_W + 1);
  localparam int unsigned MIN_BEATS = PKT_MIN_BYTES / PKT_KEEP_W;  // 4
  localparam int unsigned BUFFERS = 3;  // the last cell of a packet can take a single beat
  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTERS = 6;
  localparam int unsigned REGISTERS = COUNTERS + 1;  // RESTART_DISCARDS counts by more than one

  typedef enum int unsigned {
    CNT_PACKETS,
    CNT_HEADER,
    CNT_FRAMING,
    CNT_SHORT,
    CNT_LONG,
    CNT_ABORT,
    CNT_RESTART
  } counter_e;

  typedef struct packed {
    logic [GROUP_W-1:0]      dest;
    logic [TC_W-1:0]         tc;
    logic                    mcast;
    logic [PKT_NUMBER_W-1:0] packet;
    logic [PKT_INDEX_W-1:0]  index;
    logic                    last;
    logic [6:0]              last_bytes;
    logic                    aborted;
    logic [FILL_W-1:0]       filled;      // payload beats written, the rest reads as zero
  } cell_meta_t;

  function automatic logic [BUFFER_W-1:0] next_buffer(logic [BUFFER_W-1:0] buffer);
    return (32'(buffer) == BUFFERS - 1) ? '0 : buffer + 1'b1;
  endfunction

  // The fill count is not part of the header.
  // verilator lint_off UNUSEDSIGNAL
  function automatic rsf_cell_hdr_t cell_header(cell_meta_t meta);
    // verilator lint_on UNUSEDSIGNAL
    rsf_seg_info_t seg;
    rsf_cell_hdr_t header;
    seg = '0;
    seg.packet = meta.packet;
    seg.index = meta.index;
    seg.last = meta.last;
    seg.last_bytes = meta.last_bytes;
    seg.aborted = meta.aborted;

    header = '0;
    header.version = HDR_VERSION;
    header.mcast = meta.mcast;
    header.tc = meta.tc;
    header.dest = meta.dest;
    header.user = seg;
    header.check = header_check(BEAT_W'(header));
    return header;
  endfunction

  function automatic logic [BEAT_W-1:0] cell_beat(
      cell_meta_t meta, logic [CELL_PKT_BEATS-1:0][PKT_BEAT_W-1:0] stored, logic [1:0] beat);
    logic [CELL_PKT_BEATS-1:0][PKT_BEAT_W-1:0] payload;
    logic [BEAT_W-1:0] data;
    for (int b = 0; b < CELL_PKT_BEATS; b++) begin
      payload[b] = (32'(meta.filled) > b) ? stored[b] : '0;
    end
    unique case (beat)
      2'd0: data = {payload[0], cell_header(meta)};
      2'd1: data = {payload[2], payload[1]};
      2'd2: data = {payload[4], payload[3]};
      default: data = {payload[6], payload[5]};
    endcase
    return data;
  endfunction

  // ---------------------------------------------------------------- STATE
  logic enable_q;  // low through reset and its first cycle after
  logic in_packet_q;
  logic discard_q;
  logic [PACKET_BEATS_W-1:0] packet_beats_q;
  logic [PKT_INDEX_W-1:0] cell_index_q;
  logic [FILL_W-1:0] fill_beat_q;
  logic [GROUP_W-1:0] dest_q;
  logic [TC_W-1:0] tc_q;
  logic mcast_q;
  logic [PKT_NUMBER_W-1:0] number_q;  // next packet number of the port
  logic [PKT_NUMBER_W-1:0] packet_number_q;
  logic [BUFFER_W-1:0] fill_sel_q;
  logic [BUFFER_W-1:0] send_sel_q;
  logic [1:0] send_beat_q;
  logic [BUFFERS-1:0] ready_q;
  cell_meta_t meta_q[BUFFERS];
  logic [CELL_PKT_BEATS-1:0][PKT_BEAT_W-1:0] payload_q[BUFFERS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // IM RESTART
  // In the first cycle of the IM reset every packet not wholly handed to the IM is cut, the cells
  // held are dropped and the rest of the packet in progress is discarded up to its tlast. The
  // line takes no beat in that cycle, so the cut sees settled state.
  logic im_reset_q;
  logic restart_cut;
  logic [$clog2(BUFFERS + 2)-1:0] restart_packets;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      im_reset_q <= 1'b0;
    end else begin
      im_reset_q <= im_reset_i;
    end
  end

  assign restart_cut = im_reset_i && !im_reset_q;

  // ---------------------------------------------------------------- BEAT CHECKS
  logic take;
  logic first_beat;
  logic [PACKET_BEATS_W-1:0] beats_total;
  logic [PKT_INDEX_W-1:0] index_now;
  logic [PKT_NUMBER_W-1:0] number_now;
  logic [KEEP_COUNT_W-1:0] keep_count;
  logic keep_full;
  logic keep_run;
  logic header_bad;
  logic framing_bad;
  logic short_bad;
  logic long_bad;
  logic packet_bad;
  logic cell_done;
  logic [PKT_BEAT_W-1:0] data_kept;

  assign s_axis_tready_o = enable_q && !restart_cut && (discard_q || !ready_q[fill_sel_q]);
  assign take = s_axis_tvalid_i && s_axis_tready_o;
  assign first_beat = !in_packet_q && !discard_q;

  assign beats_total = (first_beat ? '0 : packet_beats_q) + 1'b1;
  assign index_now = first_beat ? '0 : cell_index_q;
  assign number_now = first_beat ? number_q : packet_number_q;

  always_comb begin
    keep_count = '0;
    for (int b = 0; b < PKT_KEEP_W; b++) begin
      keep_count += KEEP_COUNT_W'(s_axis_tkeep_i[b]);
    end
  end

  assign keep_full = &s_axis_tkeep_i;
  assign keep_run = (s_axis_tkeep_i[0]) && ((s_axis_tkeep_i & (s_axis_tkeep_i + 1'b1)) == '0);

  assign header_bad = first_beat && !s_axis_tuser_i[0] && (32'(s_axis_tdest_i) >= P);
  assign framing_bad = s_axis_tlast_i ? !keep_run : !keep_full;
  assign short_bad = s_axis_tlast_i && ((32'(beats_total) < MIN_BEATS)
      || ((32'(beats_total) == MIN_BEATS) && !keep_full));
  assign long_bad = 32'(beats_total) > MAX_BEATS;
  assign packet_bad = framing_bad || short_bad || long_bad;
  assign cell_done = (32'(fill_beat_q) == CELL_PKT_BEATS - 1) || s_axis_tlast_i;

  always_comb begin
    for (int b = 0; b < PKT_KEEP_W; b++) begin
      data_kept[8*b+:8] = s_axis_tkeep_i[b] ? s_axis_tdata_i[8*b+:8] : 8'h00;
    end
  end

  // ---------------------------------------------------------------- PACKET STATE
  logic good_beat;
  logic abort_cell;
  logic complete_cell;

  assign good_beat = take && !discard_q && !header_bad && !packet_bad;
  assign complete_cell = good_beat && cell_done;
  assign abort_cell = take && !discard_q && !header_bad && packet_bad && (index_now != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q <= 1'b0;
      discard_q <= 1'b0;
      packet_beats_q <= '0;
      cell_index_q <= '0;
      fill_beat_q <= '0;
      dest_q <= '0;
      tc_q <= '0;
      mcast_q <= 1'b0;
      number_q <= '0;
      packet_number_q <= '0;
      fill_sel_q <= '0;
    end else if (restart_cut) begin
      in_packet_q <= 1'b0;
      discard_q <= discard_q || in_packet_q;
      fill_beat_q <= '0;
      cell_index_q <= '0;
    end else if (take) begin
      if (first_beat) begin
        dest_q <= s_axis_tdest_i;
        tc_q <= s_axis_tuser_i[3:1];
        mcast_q <= s_axis_tuser_i[0];
        packet_number_q <= number_q;
      end
      packet_beats_q <= beats_total;

      if (discard_q) begin
        discard_q <= !s_axis_tlast_i;
      end else if (header_bad || packet_bad) begin
        in_packet_q <= 1'b0;
        discard_q <= !s_axis_tlast_i;
        fill_beat_q <= '0;
        cell_index_q <= '0;
        if (abort_cell) begin
          fill_sel_q <= next_buffer(fill_sel_q);
        end
      end else if (cell_done) begin
        in_packet_q  <= !s_axis_tlast_i;
        fill_beat_q  <= '0;
        cell_index_q <= s_axis_tlast_i ? '0 : index_now + 1'b1;
        fill_sel_q   <= next_buffer(fill_sel_q);
        if (index_now == '0) begin
          number_q <= number_q + 1'b1;
        end
      end else begin
        in_packet_q  <= 1'b1;
        fill_beat_q  <= fill_beat_q + 1'b1;
        cell_index_q <= index_now;
      end
    end
  end

  // ---------------------------------------------------------------- CELL BUFFERS
  // The ingress port's ready is rebuilt here from its two flopped parts and the input buffer's
  // take, because the take arrives too late to pass through the port and reach this unit.
  logic cell_tready;
  logic send_valid;
  logic send_last;
  logic send_take;
  logic send_done;
  logic [BUFFERS-1:0] ready_next;
  logic [BUFFER_W-1:0] send_sel_next;
  logic [1:0] send_beat_next;
  cell_meta_t fill_meta;

  assign cell_tready = cell_tready_base_i || (cell_tready_bypass_i && cell_take_i);

  assign send_valid = ready_q[send_sel_q];
  assign send_last = send_beat_q == 2'd3;
  assign send_take = send_valid && cell_tready;
  assign send_done = send_take && send_last;

  always_comb begin
    if (restart_cut) begin
      send_sel_next  = fill_sel_q;
      send_beat_next = '0;
    end else begin
      send_sel_next  = send_done ? next_buffer(send_sel_q) : send_sel_q;
      send_beat_next = send_beat_q + 2'(send_take);
    end
  end

  always_comb begin
    ready_next = ready_q;
    if (complete_cell || abort_cell) begin
      ready_next[fill_sel_q] = 1'b1;
    end
    if (send_done) begin
      ready_next[send_sel_q] = 1'b0;
    end
    if (restart_cut) begin
      ready_next = '0;
    end
  end

  always_comb begin
    fill_meta.dest = first_beat ? s_axis_tdest_i : dest_q;
    fill_meta.tc = first_beat ? s_axis_tuser_i[3:1] : tc_q;
    fill_meta.mcast = first_beat ? s_axis_tuser_i[0] : mcast_q;
    fill_meta.packet = number_now;
    fill_meta.index = index_now;
    fill_meta.last = s_axis_tlast_i || abort_cell;
    fill_meta.last_bytes = (s_axis_tlast_i && !abort_cell)
        ? 7'(fill_beat_q) * 7'(PKT_KEEP_W) + 7'(keep_count) : '0;
    fill_meta.aborted = abort_cell;
    fill_meta.filled = abort_cell ? '0 : fill_beat_q + 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (good_beat) begin
      payload_q[fill_sel_q][fill_beat_q] <= data_kept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= '0;
      send_sel_q <= '0;
      send_beat_q <= '0;
      for (int b = 0; b < BUFFERS; b++) begin
        meta_q[b] <= '0;
      end
    end else begin
      if (complete_cell || abort_cell) begin
        meta_q[fill_sel_q] <= fill_meta;
      end
      ready_q     <= ready_next;
      send_sel_q  <= send_sel_next;
      send_beat_q <= send_beat_next;
    end
  end

  // Packets cut: each held cell that ends a packet, and the packet in progress. An abort cell
  // belongs to a packet already counted as a drop.
  always_comb begin
    restart_packets = ($bits(restart_packets))'(in_packet_q);
    for (int b = 0; b < BUFFERS; b++) begin
      restart_packets +=
          ($bits(restart_packets))'(ready_q[b] && meta_q[b].last && !meta_q[b].aborted);
    end
  end

  // ---------------------------------------------------------------- CELL OUT
  // Every cell output is computed a cycle ahead from the next buffer and beat and leaves a flop
  // that drives nothing else. A cell that completes into the buffer sent next has its header and
  // first payload beat loaded only now, so its beat 0 is built from the values being written.
  cell_meta_t send_meta;
  logic fresh_cell;
  logic [PKT_BEAT_W-1:0] fresh_payload;
  logic [BEAT_W-1:0] beat_next;
  logic [BEAT_W-1:0] beat_q;  // no reset, read only with cell_tvalid_o
  logic valid_q;
  logic last_q;

  assign send_meta = meta_q[send_sel_q];
  assign fresh_cell = (complete_cell || abort_cell) && (fill_sel_q == send_sel_next);
  assign fresh_payload = (fill_beat_q == '0) ? data_kept : payload_q[fill_sel_q][0];

  always_comb begin
    if (fresh_cell) begin
      beat_next = {abort_cell ? '0 : fresh_payload, cell_header(fill_meta)};
    end else begin
      beat_next = cell_beat(meta_q[send_sel_next], payload_q[send_sel_next], send_beat_next);
    end
  end

  always_ff @(posedge clk_i) begin
    beat_q <= beat_next;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      last_q  <= 1'b0;
    end else begin
      valid_q <= ready_next[send_sel_next];
      last_q  <= send_beat_next == 2'd3;
    end
  end

  assign cell_tdata_o  = beat_q;
  assign cell_tvalid_o = valid_q;
  assign cell_tlast_o  = last_q;

  // ---------------------------------------------------------------- COUNTERS
  logic [COUNTERS-1:0] counter_inc;
  logic [COUNTER_W-1:0] counter_value[REGISTERS];
  logic reg_hit;
  logic reg_clear;
  logic [2:0] reg_index;

  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_PACKETS] = send_done && send_meta.last && !send_meta.aborted;
    counter_inc[CNT_HEADER] = take && !discard_q && header_bad;
    counter_inc[CNT_FRAMING] = take && !discard_q && !header_bad && framing_bad;
    counter_inc[CNT_SHORT] = take && !discard_q && !header_bad && !framing_bad && short_bad;
    counter_inc[CNT_LONG] = take && !discard_q && !header_bad && !framing_bad && !short_bad
        && long_bad;
    counter_inc[CNT_ABORT] = abort_cell;
  end

  assign reg_index = reg_req_i.addr[4:2];
  assign reg_hit = (reg_req_i.addr[15:8] == '0) && (reg_req_i.addr[1:0] == '0)
      && (32'(reg_req_i.addr[7:2]) < REGISTERS);
  assign reg_clear = reg_req_i.valid && reg_req_i.write && reg_hit;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .WIDTH(COUNTER_W)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(reg_clear && (32'(reg_index) == c)),
        .step_i (counter_inc[c]),
        .value_o(counter_value[c])
    );
  end

  rsf_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W($bits(restart_packets))
  ) u_restart_counter (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_clear && reg_index == 3'(CNT_RESTART)),
      .step_i (restart_cut ? restart_packets : '0),
      .value_o(counter_value[CNT_RESTART])
  );

  // ---------------------------------------------------------------- REGISTER RESPONSE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && !reg_hit;
      reg_rsp_o.rdata <= '0;
      if (reg_req_i.valid && !reg_req_i.write && reg_hit) begin
        reg_rsp_o.rdata <= counter_value[reg_index];
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_ready_low_in_reset :
  assert property (!enable_q |-> !s_axis_tready_o);
  // The cut withdraws a held cell, which the IM in reset never sees.
  a_cell_held :
  assert property (cell_tvalid_o && !cell_tready && !restart_cut |=> restart_cut
      || (cell_tvalid_o && $stable(
      {cell_tdata_o, cell_tlast_o}
  )));
  a_nothing_held_after_cut :
  assert property (restart_cut |=> ready_q == '0 && !in_packet_q);
  a_no_fill_of_ready_buffer :
  assert property (good_beat |-> !ready_q[fill_sel_q]);
  a_send_in_order :
  assert property (|ready_q |-> ready_q[send_sel_q]);
  a_packet_within_limit :
  assert property (in_packet_q |-> 32'(packet_beats_q) <= MAX_BEATS);
  a_index_within_limit :
  assert property (cell_tvalid_o |-> 32'(send_meta.index) < pkt_max_cells(CFG));
  a_beat_matches_buffer :
  assert property (cell_tvalid_o |-> cell_tdata_o == cell_beat(
      send_meta, payload_q[send_sel_q], send_beat_q
  ));
  a_fresh_cell_at_beat_zero :
  assert property (fresh_cell |-> send_beat_next == '0);
  a_valid_matches_buffer :
  assert property (cell_tvalid_o == send_valid);
  a_last_matches_beat :
  assert property (cell_tlast_o == send_last);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
