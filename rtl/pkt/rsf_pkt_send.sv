// Egress packet send: cell checks, 128-bit packet beats toward the line card, stall.
module rsf_pkt_send
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic      [         PORT_W-1:0] port_index_i,
    input  logic      [                1:0] phase_i,
    // Only the stall limit is read.
    // verilator lint_off UNUSEDSIGNAL
    input  rsf_ctrl_t                       ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                            request_i,         // a read was asked for
    input  logic                            request_first_i,
    input  logic                            request_last_i,
    output logic                            request_room_o,
    input  logic                            beat_valid_i,
    output logic                            beat_ready_o,
    input  logic      [         BEAT_W-1:0] beat_data_i,
    input  logic      [         SIDE_W-1:0] beat_side_i,
    input  logic                            beat_last_i,
    output logic      [     PKT_BEAT_W-1:0] m_axis_tdata_o,
    output logic      [     PKT_KEEP_W-1:0] m_axis_tkeep_o,
    output logic                            m_axis_tvalid_o,
    output logic                            m_axis_tlast_o,
    output logic      [PKT_TUSER_OUT_W-1:0] m_axis_tuser_o,
    input  logic                            m_axis_tready_i,
    output logic                            stalled_o,
    output logic                            stalled_status_o,  // for the status word
    output logic                            packet_sent_o,
    output logic                            packet_aborted_o,
    output logic                            error_discard_o,
    output logic                            stall_discard_o,
    output logic                            stall_declared_o
);

  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned LPORT_BITS = $clog2(N);
  // Cells asked for and not yet received. A read takes up to about four slots to its last beat.
  localparam int unsigned REQUESTS = 8;
  localparam int unsigned REQUEST_W = $clog2(REQUESTS + 1);
  localparam int unsigned REQUEST_INDEX_W = $clog2(REQUESTS);
  // Three cells, so the next packet's first cell is checked while the last two of a packet wait.
  localparam int unsigned BUFFERS = 3;
  localparam int unsigned BUFFER_W = 2;
  localparam int unsigned PACKET_TAGS = 4;  // stored packets told apart while one is cut short
  localparam int unsigned PACKET_TAG_W = $clog2(PACKET_TAGS);
  localparam int unsigned CRC_W = 32;
  localparam logic [CRC_W-1:0] CRC_INIT = 32'hFFFF_FFFF;
  localparam int unsigned TIMER_W = 17;
  localparam int unsigned CELL_PKT_BEATS = CELL_PAYLOAD_BYTES / PKT_KEEP_W;  // 7
  localparam int unsigned OUT_BEAT_W = $clog2(CELL_PKT_BEATS);
  localparam int unsigned USER_W = PKT_TUSER_OUT_W - 1;

  typedef struct packed {
    logic first;
    logic last;
  } request_t;

  function automatic logic [BUFFER_W-1:0] next_buffer(logic [BUFFER_W-1:0] buffer);
    return (32'(buffer) == BUFFERS - 1) ? '0 : buffer + 1'b1;
  endfunction

  logic enable_q;
  logic [MOD_W-1:0] om_index;
  logic [LPORT_W-1:0] local_port;

  assign om_index   = MOD_W'(port_index_i >> LPORT_BITS);
  assign local_port = LPORT_W'(port_index_i & PORT_W'(N - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
    end else begin
      enable_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- REQUEST FLAGS
  request_t request_q[REQUESTS];
  logic [REQUEST_INDEX_W-1:0] request_write_q;
  logic [REQUEST_INDEX_W-1:0] request_read_q;
  logic [REQUEST_W-1:0] request_count_q;
  request_t incoming;
  logic cell_end;

  assign request_room_o = enable_q && (32'(request_count_q) < REQUESTS);
  assign incoming = request_q[request_read_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_write_q <= '0;
      request_read_q  <= '0;
      request_count_q <= '0;
      for (int r = 0; r < REQUESTS; r++) begin
        request_q[r] <= '0;
      end
    end else begin
      if (request_i) begin
        request_q[request_write_q] <= '{first: request_first_i, last: request_last_i};
        request_write_q <= request_write_q + 1'b1;
      end
      if (cell_end) begin
        request_read_q <= request_read_q + 1'b1;
      end
      request_count_q <= request_count_q + REQUEST_W'(request_i) - REQUEST_W'(cell_end);
    end
  end

  // ---------------------------------------------------------------- CELL BUFFERS
  logic [BUFFERS-1:0] full_q;
  logic [BUFFERS-1:0] first_q;
  logic [BUFFERS-1:0] last_q;
  logic [BUFFERS-1:0] route_ok_q;
  logic [PACKET_TAG_W-1:0] packet_tag_q[BUFFERS];
  logic [CRC_W-1:0] crc_q[BUFFERS];
  logic [CRC_W-1:0] expected_q[BUFFERS];
  logic [USER_W-1:0] user_q[BUFFERS];
  logic [BEATS-1:0][BEAT_W-1:0] cell_q[BUFFERS];

  // ---------------------------------------------------------------- RECEIVE
  logic receive_active_q;
  logic [1:0] receive_beat_q;
  logic receive_keep_q;
  logic [BUFFER_W-1:0] receive_sel_q;
  logic drop_rest_q;  // later cells of a packet cut by a stall
  logic [PACKET_TAG_W-1:0] receive_tag_q;
  logic [PACKET_TAGS-1:0] cut_q;  // stored packets whose later cells were dropped
  logic [CRC_W-1:0] receive_crc_q;
  logic receive_route_q;
  logic [USER_W-1:0] receive_user_q;
  logic stalled_q;

  // Port flops
  logic beat_ready_q;
  logic stalled_port_q;

  logic beat_ready;
  logic beat_take;
  logic cell_start;
  logic keep_now;
  logic start_keep;
  logic store_end;
  logic [PACKET_TAG_W-1:0] start_tag;
  logic [CRC_W-1:0] crc_first;
  logic [CRC_W-1:0] crc_next;
  logic [CRC_W-1:0] crc_step;
  // Only the route and line-card fields of the tag are read.
  // verilator lint_off UNUSEDSIGNAL
  rsf_tag_t beat_tag;
  // verilator lint_on UNUSEDSIGNAL

  assign beat_tag = rsf_tag_t'(beat_side_i);
  assign start_keep = !stalled_q && !drop_rest_q;
  assign keep_now = receive_active_q ? receive_keep_q : start_keep;
  assign beat_ready = enable_q && (!keep_now || !full_q[receive_sel_q]);
  assign beat_take = beat_valid_i && beat_ready;
  assign cell_start = beat_take && !receive_active_q;
  assign cell_end = beat_take && beat_last_i;
  assign store_end = cell_end && keep_now;
  assign start_tag = incoming.first ? receive_tag_q + 1'b1 : receive_tag_q;

  rsf_crc32 #(
      .BYTES((BEAT_W + SIDE_W) / 8)
  ) u_crc_first (
      .crc_i (CRC_INIT),
      .data_i({beat_data_i, beat_side_i}),
      .crc_o (crc_first)
  );

  rsf_crc32 #(
      .BYTES(BEAT_W / 8)
  ) u_crc_next (
      .crc_i (receive_crc_q),
      .data_i(beat_data_i),
      .crc_o (crc_next)
  );

  assign crc_step = receive_active_q ? crc_next : crc_first;

  always_ff @(posedge clk_i) begin
    if (beat_take && keep_now) begin
      cell_q[receive_sel_q][receive_active_q?receive_beat_q : 2'd0] <= beat_data_i;
    end
  end

  // ---------------------------------------------------------------- SEND
  typedef enum logic [1:0] {
    SEND_IDLE,
    SEND_ON,
    SEND_DROP
  } send_mode_e;

  send_mode_e mode_q;
  logic [BUFFER_W-1:0] send_sel_q;
  logic [BUFFER_W-1:0] after_sel;
  logic [OUT_BEAT_W-1:0] out_beat_q;

  logic head_full;
  logic head_first;
  logic head_last;
  logic head_good;
  logic after_next;
  logic after_good;
  logic [6:0] last_bytes;
  logic [OUT_BEAT_W-1:0] final_beat;
  logic at_final;
  logic hold_decided;
  logic cut_end;
  logic head_on;
  logic head_drop;
  logic send;
  logic send_final;
  logic [4:0] tail_bytes;
  logic [PKT_BEAT_W-1:0] out_data;

  assign head_full = full_q[send_sel_q];
  assign head_first = first_q[send_sel_q];
  assign head_last = last_q[send_sel_q];
  assign head_good = route_ok_q[send_sel_q] && (~crc_q[send_sel_q] == expected_q[send_sel_q]);
  assign after_sel = next_buffer(send_sel_q);
  assign after_next = full_q[after_sel] && !first_q[after_sel];
  assign after_good = route_ok_q[after_sel] && (~crc_q[after_sel] == expected_q[after_sel]);

  // Beats of the cell on the line. The last cell of a packet ends with its last payload byte.
  assign last_bytes = cell_q[send_sel_q][0][63:57];  // segment field of the cell header
  assign final_beat = head_last ? OUT_BEAT_W'((last_bytes + 7'd15) >> 4) - 1'b1
      : OUT_BEAT_W'(CELL_PKT_BEATS - 1);
  assign at_final = out_beat_q == final_beat;
  assign tail_bytes = 5'(last_bytes - 7'({final_beat, 4'b0000}));

  // The last beat of a cell inside a packet waits for the next cell's verdict, so that a bad or
  // missing next cell can still end the packet on the line.
  assign hold_decided = after_next || cut_q[packet_tag_q[send_sel_q]];
  assign cut_end = after_next ? !after_good : 1'b1;

  assign head_on = head_first ? head_good : (mode_q == SEND_ON);
  assign head_drop = head_full && (out_beat_q == '0) && !head_on;

  always_comb begin
    out_data = '0;
    for (int b = 0; b < CELL_PKT_BEATS; b++) begin
      if (32'(out_beat_q) == b) out_data = cell_q[send_sel_q][(b+1)/2][128*((b+1)%2)+:128];
    end
  end

  assign m_axis_tvalid_o = head_full && head_on && (!at_final || head_last || hold_decided);
  assign m_axis_tdata_o = out_data;
  assign m_axis_tlast_o = at_final && (head_last || cut_end);
  assign m_axis_tkeep_o = (at_final && head_last) ? PKT_KEEP_W'((17'd1 << tail_bytes) - 1'b1) : '1;
  assign m_axis_tuser_o = {at_final && !head_last && cut_end, user_q[send_sel_q]};

  assign send = m_axis_tvalid_o && m_axis_tready_i;
  assign send_final = send && at_final;

  // ---------------------------------------------------------------- STATE
  logic stall_declare;
  logic [TIMER_W-1:0] stall_timer_q;

  assign stall_declare = m_axis_tvalid_o && !m_axis_tready_i && (phase_i == '0)
      && (ctrl_i.stall_slots != '0) && (stall_timer_q >= TIMER_W'(ctrl_i.stall_slots))
      && !stalled_q;

  // Next state of the receive side
  logic receive_active_d;
  logic receive_keep_d;
  logic drop_rest_d;
  logic [BUFFER_W-1:0] receive_sel_d;
  logic [BUFFERS-1:0] full_d;
  logic stalled_d;

  always_comb begin
    receive_active_d = beat_take ? !beat_last_i : receive_active_q;
    receive_keep_d = cell_start ? start_keep : receive_keep_q;
    drop_rest_d = drop_rest_q;
    if (cell_start && (drop_rest_q || stalled_q)) begin
      drop_rest_d = !incoming.last;
    end
    receive_sel_d = store_end ? next_buffer(receive_sel_q) : receive_sel_q;

    full_d = full_q;
    if (store_end) begin
      full_d[receive_sel_q] = 1'b1;
    end
    if (head_drop || send_final) begin
      full_d[send_sel_q] = 1'b0;
    end

    stalled_d = stalled_q;
    if (m_axis_tready_i) begin
      stalled_d = 1'b0;
    end else if (stall_declare) begin
      stalled_d = 1'b1;
    end
  end

  // The port takes the ready from a flop loaded with its next value, so the beat inputs and the
  // buffer select stay off the output path. enable_q is set on every edge that loads the flop.
  logic keep_d;
  logic beat_ready_d;

  assign keep_d = receive_active_d ? receive_keep_d : (!stalled_d && !drop_rest_d);
  assign beat_ready_d = !keep_d || !full_d[receive_sel_d];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      receive_active_q <= 1'b0;
      receive_beat_q <= '0;
      receive_keep_q <= 1'b0;
      receive_sel_q <= '0;
      drop_rest_q <= 1'b0;
      receive_tag_q <= '0;
      receive_crc_q <= '0;
      receive_route_q <= 1'b0;
      receive_user_q <= '0;
      cut_q <= '0;
      full_q <= '0;
      first_q <= '0;
      last_q <= '0;
      route_ok_q <= '0;
      for (int b = 0; b < BUFFERS; b++) begin
        packet_tag_q[b] <= '0;
        crc_q[b] <= '0;
        expected_q[b] <= '0;
        user_q[b] <= '0;
      end
      mode_q <= SEND_IDLE;
      send_sel_q <= '0;
      out_beat_q <= '0;
      stalled_q <= 1'b0;
      stall_timer_q <= '0;
      beat_ready_q <= 1'b0;
      stalled_port_q <= 1'b0;
    end else begin
      // Receive
      receive_active_q <= receive_active_d;
      receive_keep_q <= receive_keep_d;
      drop_rest_q <= drop_rest_d;
      receive_sel_q <= receive_sel_d;
      full_q <= full_d;
      beat_ready_q <= beat_ready_d;
      if (beat_take) begin
        receive_beat_q <= beat_last_i ? 2'd0 : (receive_active_q ? receive_beat_q : 2'd0) + 1'b1;
        receive_crc_q <= crc_step;
      end
      if (cell_start) begin
        receive_route_q <= (beat_tag.dest_om == om_index) && beat_tag.dest_ports[local_port];
        receive_user_q  <= {beat_tag.mcast, beat_tag.cls, beat_tag.src_port};
        if (!drop_rest_q && stalled_q && !incoming.first) begin
          cut_q[receive_tag_q] <= 1'b1;
        end
        if (!drop_rest_q && !stalled_q && incoming.first) begin
          receive_tag_q <= start_tag;
          cut_q[start_tag] <= 1'b0;
        end
      end
      if (store_end) begin
        first_q[receive_sel_q] <= incoming.first;
        last_q[receive_sel_q] <= incoming.last;
        route_ok_q[receive_sel_q] <= receive_route_q;
        packet_tag_q[receive_sel_q] <= receive_tag_q;
        crc_q[receive_sel_q] <= crc_step;
        expected_q[receive_sel_q] <= beat_side_i[CRC_W-1:0];
        user_q[receive_sel_q] <= receive_user_q;
      end

      // Send
      if (head_drop) begin
        send_sel_q <= next_buffer(send_sel_q);
        mode_q <= head_last ? SEND_IDLE : SEND_DROP;
      end else if (send) begin
        out_beat_q <= send_final ? '0 : out_beat_q + 1'b1;
        mode_q <= SEND_ON;
        if (send_final) begin
          send_sel_q <= next_buffer(send_sel_q);
          if (head_last) begin
            mode_q <= SEND_IDLE;
          end else if (cut_end) begin
            mode_q <= after_next ? SEND_DROP : SEND_IDLE;
            cut_q[packet_tag_q[send_sel_q]] <= 1'b0;
          end
        end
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

  assign beat_ready_o = beat_ready_q;

  // The port copy is loaded by its own set and clear terms, so synthesis keeps it apart from
  // stalled_q and its internal load.
  assign stalled_o = stalled_port_q;
  assign stalled_status_o = stalled_q;
  assign packet_sent_o = send && m_axis_tlast_o && !m_axis_tuser_o[PKT_TUSER_OUT_W-1];
  assign packet_aborted_o = send && m_axis_tlast_o && m_axis_tuser_o[PKT_TUSER_OUT_W-1];
  assign error_discard_o = head_drop && head_first;
  assign stall_discard_o = cell_start && !drop_rest_q && stalled_q && incoming.first;
  assign stall_declared_o = stall_declare;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_beat_requested :
  assert property (beat_valid_i |-> request_count_q != '0);
  a_request_room :
  assert property (request_i |-> 32'(request_count_q) < REQUESTS);
  a_no_first_while_dropping :
  assert property (cell_start && drop_rest_q |-> !incoming.first);
  a_axis_held :
  assert property (m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable(
      {m_axis_tdata_o, m_axis_tkeep_o, m_axis_tlast_o, m_axis_tuser_o}
  ));
  a_no_send_in_reset :
  assert property (!enable_q |-> !m_axis_tvalid_o && !beat_ready_o);
  a_last_bytes_known :
  assert property (m_axis_tvalid_o && head_last |-> (last_bytes != '0) && (last_bytes <= 7'd112));

  // Port flops against their expressions
  a_beat_ready_registered :
  assert property (beat_ready_o == beat_ready);
  a_stalled_port :
  assert property (stalled_o == stalled_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
