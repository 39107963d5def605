// Ingress cell port: AXI4-Stream intake, header checks, multicast lookup and admission.
module rsf_ingress_port
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter bit PACKET = 1'b0,  // cells are segments of packets
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic              [   PORT_W-1:0] port_index_i,
    input  logic              [          1:0] phase_i,
    // Only parts of the settings, masks and occupancy are read, and a register write clears
    // whatever its data. The mask itself is read by the assertions only.
    // verilator lint_off UNUSEDSIGNAL
    input  rsf_ctrl_t                         ctrl_i,
    input  rsf_mask_t                         mask_i,
    input  rsf_mask_t                         mask_next_i,      // mask_i of the next cycle
    input  logic              [   BEAT_W-1:0] s_axis_tdata_i,
    input  logic                              s_axis_tvalid_i,
    input  logic                              s_axis_tlast_i,
    output logic                              s_axis_tready_o,
    output logic                              ready_base_o,     // tready without a take
    output logic                              ready_bypass_o,   // tready if the head is taken
    input  rsf_ib_occupancy_t                 occupancy_i,
    output logic                              admit_o,
    output logic                              lookup_valid_o,
    output logic              [  GROUP_W-1:0] lookup_group_o,
    input  logic              [MAX_PORTS-1:0] lookup_map_i,
    output logic                              cell_valid_o,
    input  logic                              cell_ready_i,
    output rsf_ib_cell_t                      cell_o,
    input  reg_req_t                          reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t                          reg_rsp_o
);

  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned K = CFG.modules;
  localparam int unsigned P = K * N;
  localparam int unsigned LPORT_BITS = $clog2(N);
  localparam int unsigned BUFFERS = 2;
  localparam int unsigned OCC_W = CELL_ADDR_W + 1;
  localparam int unsigned POOL_W = OCC_W + LPORT_BITS + 2;  // signed pool arithmetic
  localparam logic [MAX_CMS-1:0] CM_BUILT = MAX_CMS'((1 << CFG.cms) - 1);
  localparam int unsigned COUNTER_W = 32;
  localparam int unsigned COUNTERS = 6;

  // Port position, fixed for the instance
  logic [MOD_W-1:0] im_index;
  logic [LPORT_W-1:0] local_port;
  logic [1:0] lookup_phase;

  assign im_index = MOD_W'(port_index_i >> LPORT_BITS);
  assign local_port = LPORT_W'(port_index_i & PORT_W'(N - 1));
  assign lookup_phase = 2'(local_port >> 1);

  typedef enum logic [1:0] {
    BUF_FREE,
    BUF_FILL,
    BUF_WAIT,
    BUF_READY
  } buffer_state_e;

  typedef enum logic [1:0] {
    DROP_NONE,
    DROP_FRAMING,
    DROP_HEADER,
    DROP_DEST
  } drop_reason_e;

  typedef enum int unsigned {
    CNT_ACCEPTED,
    CNT_HEADER,
    CNT_DEST,
    CNT_FRAMING,
    CNT_NO_PATH,
    CNT_STALL
  } counter_e;

  // ---------------------------------------------------------------- STATE
  logic enable_q;  // low through reset and its first cycle after
  logic intake_active_q;  // inside a cell, beats 1 to 3 expected
  logic [1:0] beat_q;
  logic discard_q;  // dropping beats up to the next tlast
  logic write_ptr_q;
  logic read_ptr_q;

  buffer_state_e state_q[BUFFERS];
  drop_reason_e drop_q[BUFFERS];
  logic lookup_pending_q[BUFFERS];
  logic map_valid_q[BUFFERS];
  logic map_empty_q[BUFFERS];  // port_map of the buffer is zero
  logic [MAX_MODULES-1:0] dest_onehot_q[BUFFERS];  // dest_om of a unicast buffer
  rsf_cell_meta_t meta_q[BUFFERS];  // index 0 holds the cell at read_ptr_q
  logic [BEATS-1:0][BEAT_W-1:0] beats_q[BUFFERS];

  logic lookup_wait_q;
  logic lookup_buffer_q;

  // Packet build: class and multicast map of the packet in progress
  logic packet_cls_q;
  logic [MAX_PORTS-1:0] packet_map_q;  // masked map of the first cell
  logic packet_map_wait_q;  // lookup of the first cell still out
  logic packet_buffer_q;  // buffer of the first cell
  logic follow_q[BUFFERS];  // later cell waiting for packet_map_q

  logic [1:0] guard_q;  // cycles left before this port may admit again

  logic ready_base_q;
  logic ready_bypass_q;
  logic lookup_valid_q;
  logic [GROUP_W-1:0] lookup_group_q;
  logic admit_q;
  logic cell_valid_q;
  logic signed [POOL_W-1:0] pool_limit_q;
  logic [OCC_W-1:0] reserve_q;
  logic [3:0] shift_q;

  // ---------------------------------------------------------------- HEADER CHECK
  // The user field travels in the beats unchecked, and the packet build reads its cell index
  // verilator lint_off UNUSEDSIGNAL
  rsf_cell_hdr_t header;
  rsf_seg_info_t header_seg;
  // verilator lint_on UNUSEDSIGNAL
  logic [7:0] header_sum;
  logic header_bad;
  logic dest_bad;
  logic first_cell;
  rsf_cell_meta_t header_meta;

  assign header = rsf_cell_hdr_t'(s_axis_tdata_i[$bits(rsf_cell_hdr_t)-1:0]);
  assign header_sum = header_check(s_axis_tdata_i);
  assign header_bad = (header.version != HDR_VERSION) || (header.reserved != '0)
      || (header.reserved_high != '0) || (header.check != header_sum);
  assign dest_bad = !header.mcast && (32'(header.dest) >= P);
  assign header_seg = rsf_seg_info_t'(header.user);
  assign first_cell = !PACKET || (header_seg.index == '0);

  always_comb begin
    header_meta = '0;
    header_meta.src_port = port_index_i;
    header_meta.cls = first_cell ? ctrl_i.class_map[header.tc] : packet_cls_q;
    header_meta.mcast = header.mcast;
    if (header.mcast) begin
      header_meta.group = header.dest;
    end else begin
      header_meta.dest_om = MOD_W'(header.dest >> LPORT_BITS);
      header_meta.dest_lport = LPORT_W'(header.dest & GROUP_W'(N - 1));
    end
  end

  // ---------------------------------------------------------------- INTAKE
  logic take;
  logic leave;
  logic beat_take;
  logic cell_start;
  logic cell_end;
  logic framing_bad;

  // The ready is split so that no gate sits between cell_ready_i and a flop here. The bypass
  // half lets the buffer handed to the input buffer in this cycle take the next beat 0 at once,
  // which keeps line rate when the input buffer takes a cell late in its slot.
  assign take = cell_valid_q && cell_ready_i;
  assign s_axis_tready_o = ready_base_q || (ready_bypass_q && cell_ready_i);
  assign ready_base_o = ready_base_q;
  assign ready_bypass_o = ready_bypass_q;

  assign beat_take = s_axis_tvalid_i && s_axis_tready_o;
  assign cell_start = beat_take && !discard_q && !intake_active_q;
  assign cell_end = beat_take && !discard_q && (s_axis_tlast_i || (beat_q == 2'd3));
  assign framing_bad = (beat_q == 2'd3) ? !s_axis_tlast_i : s_axis_tlast_i;

  // ---------------------------------------------------------------- MULTICAST LOOKUP
  logic lookup_select;
  logic lookup_issue;
  logic [MAX_MODULES-1:0] om_usable;
  logic [MAX_PORTS-1:0] port_usable;

  assign lookup_select = lookup_pending_q[read_ptr_q] ? read_ptr_q : !read_ptr_q;
  assign lookup_issue = lookup_valid_q;
  assign lookup_valid_o = lookup_valid_q;
  assign lookup_group_o = lookup_group_q;

  always_comb begin
    port_usable = '0;
    for (int om = 0; om < MAX_MODULES; om++) begin
      for (int lport = 0; lport < N; lport++) begin
        port_usable[om*N+lport] = om_usable[om];
      end
    end
  end

  // ---------------------------------------------------------------- PACKET MAP
  // In the packet build only the first cell of a packet is looked up. Its masked map is kept
  // and a later cell takes it, masked again with the OMs usable then, so ports only leave the
  // packet's set. The first map is back at least two cycles before a later cell is complete.
  logic [MAX_PORTS-1:0] carried_map;
  logic first_map_back;
  logic follow_load[BUFFERS];

  assign carried_map = packet_map_q & port_usable;
  assign first_map_back = lookup_wait_q && packet_map_wait_q && (lookup_buffer_q == packet_buffer_q);

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      follow_load[b] = follow_q[b] && !packet_map_wait_q;
    end
  end

  // ---------------------------------------------------------------- HEAD AND ADMISSION
  // Drops are taken at the head only, so the buffers stay in arrival order. The cell behind an
  // admitted head may be admitted too, which keeps line rate when the head is taken late.
  logic head;
  logic head_wait;
  logic head_inflight;
  logic head_drop;
  logic head_reason_drop;
  logic candidate;
  logic cell_admit;
  logic [MAX_MODULES-1:0] om_path;
  logic buffer_mcast[BUFFERS];
  logic [GROUP_W-1:0] buffer_group[BUFFERS];
  logic buffer_resolved[BUFFERS];
  logic buffer_path[BUFFERS];

  function automatic logic no_path(logic [MOD_W-1:0] om, rsf_mask_t mask);
    return !mask.om[om] || (!mask.direct[im_index][om] && ((mask.cm & CM_BUILT) == '0));
  endfunction

  function automatic logic usable(int om, logic [MAX_MODULES-1:0] om_mask,
                                  logic [MAX_MODULES-1:0] direct_mask);
    return om_mask[om] && direct_mask[om] && (om < K);
  endfunction

  // The path and usable terms are registered from the mask of the next cycle, so no input
  // reaches admit_o. They reset to the terms of the mask with everything built, which is the
  // reset value of the mask. After an IM restart the mask is held at zero, and the terms then
  // differ for the first cycle only, while every buffer is still free.
  logic [MAX_MODULES-1:0] om_path_q;
  logic [MAX_MODULES-1:0] om_usable_q;
  logic [MAX_MODULES-1:0] om_path_next;
  logic [MAX_MODULES-1:0] om_usable_next;

  always_comb begin
    for (int om = 0; om < MAX_MODULES; om++) begin
      om_path_next[om]   = !no_path(MOD_W'(om), mask_next_i);
      om_usable_next[om] = usable(om, mask_next_i.om, mask_next_i.direct[im_index]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      om_path_q   <= MAX_MODULES'((1 << K) - 1);
      om_usable_q <= MAX_MODULES'((1 << K) - 1);
    end else begin
      om_path_q   <= om_path_next;
      om_usable_q <= om_usable_next;
    end
  end

  assign om_path   = om_path_q;
  assign om_usable = om_usable_q;

  // A multicast buffer has no destination bit set
  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_mcast[b] = meta_q[1'(b) ^ read_ptr_q].mcast;
      buffer_group[b] = meta_q[1'(b) ^ read_ptr_q].group;
      buffer_resolved[b] = (drop_q[b] == DROP_NONE) && (!buffer_mcast[b] || map_valid_q[b]);
      buffer_path[b] = ((dest_onehot_q[b] & om_path) != '0) || (buffer_mcast[b] && !map_empty_q[b]);
    end
  end

  assign head = read_ptr_q;
  assign head_wait = state_q[head] == BUF_WAIT;
  assign head_inflight = lookup_wait_q && (lookup_buffer_q == head);
  assign head_reason_drop = head_wait && (drop_q[head] != DROP_NONE) && !head_inflight;
  assign head_drop = head_reason_drop || (head_wait && buffer_resolved[head] && !buffer_path[head]);
  assign leave = take || head_drop;

  assign candidate = (state_q[read_ptr_q] == BUF_READY) ? !read_ptr_q : read_ptr_q;
  assign cell_admit = admit_q;
  assign admit_o = admit_q;

  // Rule terms from the occupancy of the previous cycle
  logic [OCC_W-1:0] own_cells;
  logic below_reserve;
  logic [OCC_W-1:0] own_shared;
  logic signed [POOL_W-1:0] shared_free;
  logic signed [POOL_W-1:0] shared_limit;
  logic shared_ok;
  logic reserve_group_ok;
  logic shared_group_ok;
  logic [POOL_W-1:0] reserved_total;
  logic signed [POOL_W-1:0] pool_limit;
  logic admit_ok;
  logic admit_open_next;  // rule met and guard_q at zero in the next cycle

  assign reserved_total = POOL_W'(ctrl_i.ib_reserve) << LPORT_BITS;
  assign pool_limit = $signed(POOL_W'(CFG.ib_cells) - reserved_total - POOL_W'(N));

  assign own_cells = occupancy_i.port_cells[local_port];
  assign below_reserve = own_cells < reserve_q;
  assign own_shared = own_cells - reserve_q;
  assign shared_free = pool_limit_q - $signed(POOL_W'(occupancy_i.used));
  assign shared_limit = shared_free >>> shift_q;
  assign shared_ok = (shared_free > 0) && ($signed(POOL_W'(own_shared)) < shared_limit);
  assign reserve_group_ok = 32'(occupancy_i.min_group_free) > 2 * N;
  assign admit_ok = below_reserve ? reserve_group_ok : (shared_ok && shared_group_ok);
  assign admit_open_next = admit_ok && !cell_admit && (guard_q <= 2'd1);

  // Multicast cells are held to the limit that sizes the page RAM for their markers. The margin
  // covers two admitted cells per port and the cells taken while the count lags.
  localparam int unsigned MCAST_TAKEN_LAG = 8;
  localparam int unsigned MCAST_ADMIT = mcast_limit(CFG) - 2 * N - MCAST_TAKEN_LAG;
  logic mcast_ok;

  assign mcast_ok = 32'(occupancy_i.mcast_cells) < MCAST_ADMIT;
  assign shared_group_ok = 32'(occupancy_i.min_group_free) > 2 * N + 32'(reserve_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserve_q <= '0;
      shift_q <= '0;
      pool_limit_q <= '0;
      guard_q <= '0;
    end else begin
      reserve_q <= ctrl_i.ib_reserve;
      shift_q <= ctrl_i.ib_shift;
      pool_limit_q <= pool_limit;
      if (cell_admit) begin
        guard_q <= 2'd3;
      end else if (guard_q != '0) begin
        guard_q <= guard_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- BUFFER CONTROL
  logic intake_active_next;
  logic [1:0] beat_next;
  logic discard_next;
  logic write_ptr_next;
  logic read_ptr_next;
  logic lookup_wait_next;
  logic lookup_buffer_next;
  logic packet_cls_next;
  logic [MAX_PORTS-1:0] packet_map_next;
  logic packet_map_wait_next;
  logic packet_buffer_next;
  buffer_state_e state_next[BUFFERS];
  drop_reason_e drop_next[BUFFERS];
  logic lookup_pending_next[BUFFERS];
  logic map_valid_next[BUFFERS];
  logic follow_next[BUFFERS];

  always_comb begin
    intake_active_next = intake_active_q;
    beat_next = beat_q;
    discard_next = discard_q;
    write_ptr_next = write_ptr_q;
    read_ptr_next = read_ptr_q;
    lookup_buffer_next = lookup_buffer_q;
    packet_cls_next = packet_cls_q;
    packet_map_next = packet_map_q;
    packet_map_wait_next = packet_map_wait_q;
    packet_buffer_next = packet_buffer_q;
    state_next = state_q;
    drop_next = drop_q;
    lookup_pending_next = lookup_pending_q;
    map_valid_next = map_valid_q;
    follow_next = follow_q;

    // Head leaves
    if (leave) begin
      state_next[head] = BUF_FREE;
      lookup_pending_next[head] = 1'b0;
      follow_next[head] = 1'b0;
      if (head == packet_buffer_q) begin
        packet_map_wait_next = 1'b0;
      end
      read_ptr_next = !read_ptr_q;
    end
    if (cell_admit) begin
      state_next[candidate] = BUF_READY;
    end

    // Lookup
    lookup_wait_next = lookup_issue;
    if (lookup_issue) begin
      lookup_buffer_next = lookup_select;
      lookup_pending_next[lookup_select] = 1'b0;
    end
    if (lookup_wait_q) begin
      map_valid_next[lookup_buffer_q] = 1'b1;
    end

    // Packet map
    if (first_map_back) begin
      packet_map_wait_next = 1'b0;
      packet_map_next = lookup_map_i & port_usable;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (follow_load[b]) begin
        follow_next[b] = 1'b0;
        map_valid_next[b] = 1'b1;
      end
    end

    // Beats
    if (beat_take && discard_q) begin
      discard_next = !s_axis_tlast_i;
    end
    if (cell_start) begin
      state_next[write_ptr_q] = BUF_FILL;
      drop_next[write_ptr_q] = header_bad ? DROP_HEADER : dest_bad ? DROP_DEST : DROP_NONE;
      lookup_pending_next[write_ptr_q] = header.mcast && !header_bad && first_cell;
      follow_next[write_ptr_q] = header.mcast && !header_bad && !first_cell;
      map_valid_next[write_ptr_q] = 1'b0;
      if (first_cell) begin
        packet_cls_next = header_meta.cls;
        packet_map_next = '0;
        packet_map_wait_next = header.mcast && !header_bad;
        packet_buffer_next = write_ptr_q;
      end
    end
    if (beat_take && !discard_q) begin
      beat_next = beat_q + 1'b1;
      intake_active_next = 1'b1;
    end
    if (cell_end) begin
      state_next[write_ptr_q] = BUF_WAIT;
      beat_next = '0;
      intake_active_next = 1'b0;
      write_ptr_next = !write_ptr_q;
      if (framing_bad) begin
        drop_next[write_ptr_q] = DROP_FRAMING;
        lookup_pending_next[write_ptr_q] = 1'b0;
        follow_next[write_ptr_q] = 1'b0;
        discard_next = !s_axis_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      intake_active_q <= 1'b0;
      beat_q <= '0;
      discard_q <= 1'b0;
      write_ptr_q <= 1'b0;
      read_ptr_q <= 1'b0;
      lookup_wait_q <= 1'b0;
      lookup_buffer_q <= 1'b0;
      packet_cls_q <= 1'b0;
      packet_map_q <= '0;
      packet_map_wait_q <= 1'b0;
      packet_buffer_q <= 1'b0;
      for (int b = 0; b < BUFFERS; b++) begin
        state_q[b] <= BUF_FREE;
        drop_q[b] <= DROP_NONE;
        lookup_pending_q[b] <= 1'b0;
        map_valid_q[b] <= 1'b0;
        follow_q[b] <= 1'b0;
      end
    end else begin
      enable_q <= 1'b1;
      intake_active_q <= intake_active_next;
      beat_q <= beat_next;
      discard_q <= discard_next;
      write_ptr_q <= write_ptr_next;
      read_ptr_q <= read_ptr_next;
      lookup_wait_q <= lookup_wait_next;
      lookup_buffer_q <= lookup_buffer_next;
      packet_cls_q <= packet_cls_next;
      packet_map_q <= packet_map_next;
      packet_map_wait_q <= packet_map_wait_next;
      packet_buffer_q <= packet_buffer_next;
      state_q <= state_next;
      drop_q <= drop_next;
      lookup_pending_q <= lookup_pending_next;
      map_valid_q <= map_valid_next;
      follow_q <= follow_next;
    end
  end

  // ---------------------------------------------------------------- BUFFER DATA
  // The data of buffer b is kept at index b ^ read_ptr_q, so the head cell always sits at
  // index 0 and cell_o needs no select. When the head leaves, index 1 moves down, and a write
  // goes to the index its buffer will have after the move. The group moves up as well, so the
  // lookup group of a free buffer stays what it was.
  logic [BUFFERS-1:0] buffer_index;  // index of each buffer in the next cycle

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      buffer_index[b] = 1'(b) ^ read_ptr_next;
    end
  end

  always_ff @(posedge clk_i) begin
    if (leave) begin
      meta_q[0] <= meta_q[1];
      beats_q[0] <= beats_q[1];
      meta_q[1].group <= meta_q[0].group;
    end
    if (beat_take && !discard_q) begin
      beats_q[buffer_index[write_ptr_q]][beat_q] <= s_axis_tdata_i;
    end
    if (cell_start) begin
      meta_q[buffer_index[write_ptr_q]] <= header_meta;
    end
    if (lookup_wait_q) begin
      meta_q[buffer_index[lookup_buffer_q]].port_map <= lookup_map_i & port_usable;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (follow_load[b]) begin
        meta_q[buffer_index[b]].port_map <= carried_map;
      end
    end
  end

  // Decision terms of the next cycle
  logic map_empty_next[BUFFERS];
  logic [MAX_MODULES-1:0] dest_onehot_next[BUFFERS];
  logic mcast_next[BUFFERS];
  logic [GROUP_W-1:0] group_next[BUFFERS];

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      map_empty_next[b] = map_empty_q[b];
      dest_onehot_next[b] = dest_onehot_q[b];
      mcast_next[b] = buffer_mcast[b];
      group_next[b] = buffer_group[b];
      if (cell_start && (write_ptr_q == 1'(b))) begin
        map_empty_next[b] = 1'b1;
        dest_onehot_next[b] = header.mcast ? '0 : MAX_MODULES'(1) << header_meta.dest_om;
        mcast_next[b] = header_meta.mcast;
        group_next[b] = header_meta.group;
      end
      if (lookup_wait_q && (lookup_buffer_q == 1'(b))) begin
        map_empty_next[b] = (lookup_map_i & port_usable) == '0;
      end
      if (follow_load[b]) begin
        map_empty_next[b] = carried_map == '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    map_empty_q   <= map_empty_next;
    dest_onehot_q <= dest_onehot_next;
  end

  // ---------------------------------------------------------------- OUTPUT REGISTERS
  // Every output to another unit leaves a flop that is loaded with the value its expression
  // will have in the next cycle. The lookup phase assumes that phase_i steps by one each cycle.
  logic lookup_select_next;
  logic candidate_next;
  logic admissible_next[BUFFERS];

  assign lookup_select_next = lookup_pending_next[read_ptr_next] ? read_ptr_next : !read_ptr_next;
  assign candidate_next = (state_next[read_ptr_next] == BUF_READY) ? !read_ptr_next : read_ptr_next;

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      admissible_next[b] = (state_next[b] == BUF_WAIT) && (drop_next[b] == DROP_NONE)
          && (!mcast_next[b] || map_valid_next[b])
          && (((dest_onehot_next[b] & om_path_next) != '0)
          || (mcast_next[b] && !map_empty_next[b] && mcast_ok));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_base_q <= 1'b0;
      ready_bypass_q <= 1'b0;
      lookup_valid_q <= 1'b0;
      admit_q <= 1'b0;
      cell_valid_q <= 1'b0;
    end else begin
      ready_base_q <= discard_next || intake_active_next || (state_next[write_ptr_next] == BUF_FREE);
      ready_bypass_q <= (state_next[read_ptr_next] == BUF_READY) && (read_ptr_next == write_ptr_next);
      lookup_valid_q <= (2'(phase_i + 2'd1) == lookup_phase)
          && (lookup_pending_next[0] || lookup_pending_next[1]);
      admit_q <= admissible_next[candidate_next] && admit_open_next;
      cell_valid_q <= state_next[read_ptr_next] == BUF_READY;
    end
  end

  // No reset, like the meta it is copied from. In reset the next state is the reset state, so
  // the group is right from the first cycle after.
  always_ff @(posedge clk_i) begin
    lookup_group_q <= group_next[lookup_select_next];
  end

  // ---------------------------------------------------------------- HEAD CELL
  assign cell_valid_o = cell_valid_q;
  assign cell_o.meta = meta_q[0];
  assign cell_o.beats = beats_q[0];

  // ---------------------------------------------------------------- COUNTERS
  logic [COUNTERS-1:0] counter_inc;
  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0][COUNTER_W-1:0] counter_value;
  logic [5:0] reg_index;
  logic reg_hit;

  always_comb begin
    counter_inc = '0;
    counter_inc[CNT_ACCEPTED] = cell_admit;
    counter_inc[CNT_HEADER] = head_reason_drop && (drop_q[head] == DROP_HEADER);
    counter_inc[CNT_DEST] = head_reason_drop && (drop_q[head] == DROP_DEST);
    counter_inc[CNT_FRAMING] = head_reason_drop && (drop_q[head] == DROP_FRAMING);
    counter_inc[CNT_NO_PATH] = head_drop && !head_reason_drop;
    counter_inc[CNT_STALL] = s_axis_tvalid_i && !s_axis_tready_o;
  end

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .WIDTH (COUNTER_W),
        .STEP_W(1)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(counter_clear[c]),
        .step_i (counter_inc[c]),
        .value_o(counter_value[c])
    );
  end

  // ---------------------------------------------------------------- REGISTER RESPONSE
  assign reg_index = reg_req_i.addr[7:2];
  assign reg_hit = (reg_req_i.addr[15:8] == '0) && (reg_req_i.addr[1:0] == '0)
      && (32'(reg_index) < COUNTERS);

  rsf_reg_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (COUNTERS)
  ) u_reg_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .counter_hit_i  (reg_hit),
      .counter_index_i(32'(reg_index)),
      .counter_value_i(counter_value),
      .status_hit_i   (1'b0),
      .status_data_i  ('0),
      .counter_clear_o(counter_clear),
      .reg_rsp_o      (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  if ((1 << LPORT_BITS) != N) begin : g_power_of_two
    $error("rsf_ingress_port needs a power-of-two ports_per_module");
  end

  // Reference buffers, indexed by buffer
  rsf_cell_meta_t model_meta_q[BUFFERS];
  logic [BEATS-1:0][BEAT_W-1:0] model_beats_q[BUFFERS];
  logic model_written_q[BUFFERS];  // meta written since reset
  rsf_ib_cell_t model_head;
  rsf_ib_cell_t stored_cell[BUFFERS];
  rsf_ib_cell_t model_cell[BUFFERS];

  always_ff @(posedge clk_i) begin
    if (beat_take && !discard_q) begin
      model_beats_q[write_ptr_q][beat_q] <= s_axis_tdata_i;
    end
    if (cell_start) begin
      model_meta_q[write_ptr_q] <= header_meta;
    end
    if (lookup_wait_q) begin
      model_meta_q[lookup_buffer_q].port_map <= lookup_map_i & port_usable;
    end
    for (int b = 0; b < BUFFERS; b++) begin
      if (follow_load[b]) begin
        model_meta_q[b].port_map <= carried_map;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BUFFERS; b++) begin
        model_written_q[b] <= 1'b0;
      end
    end else if (cell_start) begin
      model_written_q[write_ptr_q] <= 1'b1;
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      stored_cell[b].meta = meta_q[1'(b) ^ read_ptr_q];
      stored_cell[b].beats = beats_q[1'(b) ^ read_ptr_q];
      model_cell[b].meta = model_meta_q[b];
      model_cell[b].beats = model_beats_q[b];
    end
  end

  assign model_head = model_cell[read_ptr_q];

  a_cell_from_head :
  assert property (cell_valid_o |-> cell_o == model_head);
  for (genvar b = 0; b < BUFFERS; b++) begin : g_buffer_check
    a_buffer_data :
    assert property (((state_q[b] == BUF_WAIT) || (state_q[b] == BUF_READY))
        && (drop_q[b] != DROP_FRAMING) |-> stored_cell[b] == model_cell[b]);
    a_buffer_mcast :
    assert property (state_q[b] != BUF_FREE |-> buffer_mcast[b] == model_meta_q[b].mcast);
    a_buffer_group :
    assert property (model_written_q[b] |-> buffer_group[b] == model_meta_q[b].group);
  end

  a_ready_inside_cell :
  assert property (enable_q && (intake_active_q || discard_q) |-> s_axis_tready_o);
  a_ready_low_in_reset :
  assert property (!enable_q |-> !s_axis_tready_o);
  a_cell_held :
  assert property (cell_valid_o && !cell_ready_i |=> cell_valid_o && $stable(cell_o));
  a_admit_spacing :
  assert property (admit_o |=> !admit_o [* 3]);
  a_lookup_phase :
  assert property (lookup_valid_o |-> phase_i == lookup_phase);
  a_ready_in_order :
  assert property ((state_q[!read_ptr_q] == BUF_READY) |-> (state_q[read_ptr_q] == BUF_READY));
  a_admit_not_head_drop :
  assert property (!(cell_admit && head_drop && (candidate == head)));
  a_map_for_live_buffer :
  assert property (lookup_wait_q |-> state_q[lookup_buffer_q] != BUF_FREE);
  a_line_card_valid_held :
  assert property (s_axis_tvalid_i && !s_axis_tready_o && enable_q |=> s_axis_tvalid_i);
  a_line_card_beat_held :
  assert property (s_axis_tvalid_i && !s_axis_tready_o && enable_q |=> $stable(
      {s_axis_tdata_i, s_axis_tlast_i}
  ));
  a_phase_steps :
  assert property (enable_q |-> phase_i == 2'($past(phase_i) + 1'b1));
  for (genvar b = 0; b < BUFFERS; b++) begin : g_map_empty_check
    a_map_empty :
    assert property (state_q[b] != BUF_FREE
        |-> map_empty_q[b] == (model_meta_q[b].port_map == '0));
    a_dest_onehot :
    assert property (state_q[b] != BUF_FREE && !model_meta_q[b].mcast
        |-> dest_onehot_q[b] == MAX_MODULES'(1) << model_meta_q[b].dest_om);
  end
  for (genvar om = 0; om < MAX_MODULES; om++) begin : g_mask_terms_check
    a_om_path :
    assert property (enable_q |-> om_path_q[om] == !no_path(MOD_W'(om), mask_i));
    a_om_usable :
    assert property (enable_q |-> om_usable_q[om] == usable(
        om, mask_i.om, mask_i.direct[im_index]
    ));
  end
  a_admitted_unicast_dest :
  assert property (cell_admit && !model_meta_q[candidate].mcast
      |-> 32'(model_meta_q[candidate].dest_om) < K);
  for (genvar b = 0; b < BUFFERS; b++) begin : g_follow_check
    a_cell_build_no_follow :
    assert property (!PACKET |-> !follow_q[b]);
    a_follow_live :
    assert property (follow_q[b] |-> state_q[b] != BUF_FREE && drop_q[b] == DROP_NONE);
    a_follow_in_time :
    assert property (state_q[b] == BUF_WAIT |-> !follow_q[b]);
  end

  // Registered outputs against their expressions
  logic admit_open_q;  // rule met in the previous cycle and guard_q at zero
  logic mcast_ok_q;
  logic take_expected;
  logic write_buffer_free;
  logic tready_expected;
  logic ready_base_expected;
  logic ready_bypass_expected;
  logic lookup_valid_expected;
  logic [GROUP_W-1:0] lookup_group_expected;
  logic model_resolved[BUFFERS];
  logic buffer_admissible[BUFFERS];
  logic admit_expected;
  logic cell_valid_expected;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      admit_open_q <= 1'b0;
      mcast_ok_q <= 1'b0;
    end else begin
      admit_open_q <= admit_ok && !cell_admit && (guard_q <= 2'd1);
      mcast_ok_q <= mcast_ok;
    end
  end

  always_comb begin
    for (int b = 0; b < BUFFERS; b++) begin
      model_resolved[b] = (drop_q[b] == DROP_NONE) && (!model_meta_q[b].mcast || map_valid_q[b]);
      buffer_admissible[b] = (state_q[b] == BUF_WAIT) && model_resolved[b]
          && (((dest_onehot_q[b] & om_path) != '0)
          || (model_meta_q[b].mcast && !map_empty_q[b] && mcast_ok_q));
    end
  end

  assign take_expected = (state_q[read_ptr_q] == BUF_READY) && cell_ready_i;
  assign write_buffer_free = (state_q[write_ptr_q] == BUF_FREE)
      || (take_expected && (read_ptr_q == write_ptr_q));
  assign tready_expected = enable_q && (discard_q || intake_active_q || write_buffer_free);
  assign ready_base_expected = enable_q
      && (discard_q || intake_active_q || (state_q[write_ptr_q] == BUF_FREE));
  assign ready_bypass_expected = enable_q && (state_q[read_ptr_q] == BUF_READY)
      && (read_ptr_q == write_ptr_q);
  assign lookup_valid_expected = enable_q && (phase_i == lookup_phase)
      && lookup_pending_q[lookup_select];
  assign lookup_group_expected = model_meta_q[lookup_select].group;
  assign admit_expected = buffer_admissible[candidate] && admit_open_q;
  assign cell_valid_expected = state_q[read_ptr_q] == BUF_READY;

  a_admit_open :
  assert property (admit_open_q == ($past(admit_ok) && (guard_q == '0)));
  a_tready_registered :
  assert property (s_axis_tready_o == tready_expected);
  a_tready_split :
  assert property (s_axis_tready_o == (ready_base_o || (ready_bypass_o && cell_ready_i)));
  a_ready_base_registered :
  assert property (ready_base_o == ready_base_expected);
  a_ready_bypass_registered :
  assert property (ready_bypass_o == ready_bypass_expected);
  a_take_registered :
  assert property (take == take_expected);
  a_lookup_valid_registered :
  assert property (lookup_valid_o == lookup_valid_expected);
  a_lookup_group_registered :
  assert property (lookup_group_o == buffer_group[lookup_select]);
  a_lookup_group_model :
  assert property (lookup_valid_o || model_written_q[lookup_select]
      |-> lookup_group_o == lookup_group_expected);
  a_admit_registered :
  assert property (admit_o == admit_expected);
  a_cell_valid_registered :
  assert property (cell_valid_o == cell_valid_expected);

  // Class and map of the last first cell handed on, matched to later cells by packet number
  // verilator lint_off UNUSEDSIGNAL
  rsf_seg_info_t out_seg;
  // verilator lint_on UNUSEDSIGNAL
  logic out_first_seen_q;
  logic [PKT_NUMBER_W-1:0] out_packet_q;
  logic out_cls_q;
  logic [MAX_PORTS-1:0] out_map_q;

  assign out_seg = rsf_seg_info_t'(cell_o.beats[0][111:32]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_first_seen_q <= 1'b0;
      out_packet_q <= '0;
      out_cls_q <= 1'b0;
      out_map_q <= '0;
    end else if (take && (out_seg.index == '0)) begin
      out_first_seen_q <= 1'b1;
      out_packet_q <= out_seg.packet;
      out_cls_q <= cell_o.meta.cls;
      out_map_q <= cell_o.meta.port_map;
    end
  end

  a_later_cell_carries_packet :
  assert property (PACKET && take && (out_seg.index != '0) && out_first_seen_q
      && (out_seg.packet == out_packet_q)
      |-> (cell_o.meta.cls == out_cls_q) && ((cell_o.meta.port_map & ~out_map_q) == '0));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
