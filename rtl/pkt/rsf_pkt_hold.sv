// Open packets of an input buffer, held per ingress port until they close or break.
module rsf_pkt_hold
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    localparam int unsigned N       = CFG.ports_per_module,
    localparam int unsigned ROW_AW  = $clog2(CFG.ib_cells / CFG.ports_per_module),
    localparam int unsigned ENQ_W   = $clog2(WRITES_PER_CYCLE + 1),
    localparam int unsigned CELLS_W = CELL_ADDR_W + 2
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic             [                 1:0]              phase_i,
    input  logic                                                 enable_i,
    input  logic             [       IM_QUEUES-1:0]              tail_open_i,
    // cells written, in order
    input  logic             [WRITES_PER_CYCLE-1:0]              in_valid_i,
    input  logic             [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] in_queue_i,
    input  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]              in_entry_i,
    input  rsf_seg_info_t    [WRITES_PER_CYCLE-1:0]              in_seg_i,
    // cells of closed packets toward the queues, in order
    output logic             [WRITES_PER_CYCLE-1:0]              link_valid_o,
    output logic             [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] link_queue_o,
    output rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]              link_entry_o,
    // rows of broken packets, one per group a cycle
    input  logic             [               N-1:0]              free_busy_i,
    output logic             [               N-1:0]              free_valid_o,
    output logic             [               N-1:0][ ROW_AW-1:0] free_row_o,
    output logic             [               N-1:0][LPORT_W-1:0] free_port_o,
    // placement
    output logic             [               N-1:0]              room_o,
    // status
    output logic [NUM_CLASSES-1:0][    CELLS_W-1:0]              closed_mcast_o,
    output logic             [         CELLS_W-1:0]              held_cells_o,
    output logic             [           ENQ_W-1:0]              discards_o,
    output logic                                                 parity_error_o
);

  localparam int unsigned W = WRITES_PER_CYCLE;
  localparam int unsigned K = CFG.modules;
  localparam int unsigned MAX_CELLS_PKT = pkt_max_cells(CFG);
  // Room for the largest open packet plus the closed cells that wait for the link step.
  localparam int unsigned DEPTH = 2 ** $clog2(MAX_CELLS_PKT + 4 * PAGE_CELLS);
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = PTR_W + 1;
  localparam int unsigned GROUP_AW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned PORT_AW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned OFFSET_W = $clog2(W + 1);

  typedef logic [PTR_W-1:0] ptr_t;
  typedef logic [HELD_W-1:0] count_t;

  typedef struct packed {
    logic [QUEUE_W-1:0] target;
    rsf_queue_entry_t   entry;
  } held_t;

  // PORT STATE
  held_t  [N-1:0][DEPTH-1:0] data_q;
  logic   [N-1:0][DEPTH-1:0] free_q;   // row is freed, not linked
  logic   [N-1:0][DEPTH-1:0] last_q;   // last cell of a closed packet
  ptr_t   [N-1:0]            head_q;
  ptr_t   [N-1:0]            tail_q;
  count_t [N-1:0]            held_q;   // cells from head to tail
  count_t [N-1:0]            open_q;   // cells of the open packet, at the tail end
  logic   [N-1:0][PKT_INDEX_W-1:0] expect_q;
  logic   [N-1:0]            dropping_q;  // rest of a broken packet is freed without a count

  // ARRIVALS
  // A port writes at most one cell a slot, so it has at most one slot in a cycle.
  logic          [N-1:0] arrive;
  held_t         [N-1:0] arrive_data;
  rsf_seg_info_t [N-1:0] arrive_seg;

  always_comb begin
    arrive = '0;
    arrive_data = '0;
    arrive_seg = '0;
    for (int unsigned slot = 0; slot < W; slot++) begin
      if (in_valid_i[slot]) begin
        arrive[32'(in_entry_i[slot].lport)%N] = 1'b1;
        arrive_data[32'(in_entry_i[slot].lport)%N] = '{target: in_queue_i[slot], entry: in_entry_i[slot]};
        arrive_seg[32'(in_entry_i[slot].lport)%N] = in_seg_i[slot];
      end
    end
  end

  // PACKET RULES
  logic [N-1:0] cut;        // the open packet is freed
  logic [N-1:0] self_free;  // the arriving cell is freed
  logic [N-1:0] close;      // the arriving cell closes its packet
  logic [N-1:0] count_event;
  logic [N-1:0] dropping_next;

  always_comb begin
    logic is_open;
    logic fits;
    logic [PKT_INDEX_W-1:0] index;
    for (int unsigned port = 0; port < N; port++) begin
      is_open = open_q[port] != '0;
      index = arrive_seg[port].index;
      fits = 32'(index) < MAX_CELLS_PKT;
      cut[port] = 1'b0;
      self_free[port] = 1'b0;
      close[port] = 1'b0;
      count_event[port] = 1'b0;
      dropping_next[port] = dropping_q[port];
      if (arrive[port]) begin
        if (arrive_seg[port].aborted) begin
          cut[port] = is_open;
          self_free[port] = 1'b1;
          count_event[port] = is_open || !dropping_q[port];
          dropping_next[port] = 1'b0;
        end else if (index == '0) begin
          cut[port] = is_open;
          close[port] = arrive_seg[port].last;
          count_event[port] = is_open;
          dropping_next[port] = 1'b0;
        end else if (is_open && index == expect_q[port] && fits) begin
          close[port] = arrive_seg[port].last;
        end else begin
          cut[port] = is_open;
          self_free[port] = 1'b1;
          count_event[port] = is_open || !dropping_q[port];
          dropping_next[port] = !arrive_seg[port].last;
        end
      end
    end
  end

  // LINK AND FREE STEP
  // Every cycle but phase 2 takes up to W cells from the fronts of the ports, as the write
  // placement does. A packet that is partly linked keeps the front until its last cell, so
  // the cells of one packet stay together in every queue they enter.
  logic active;
  logic [N-1:0][W-1:0] window_free;
  logic [N-1:0][W-1:0] window_last;
  held_t [N-1:0][W-1:0] window_data;
  count_t [N-1:0] ready;

  assign active = enable_i && phase_i != 2'd2;

  for (genvar port = 0; port < N; port++) begin : g_window
    assign ready[port] = held_q[port] - open_q[port];
    for (genvar offset = 0; offset < W; offset++) begin : g_offset
      ptr_t index;
      assign index = head_q[port] + ptr_t'(offset);
      assign window_free[port][offset] = free_q[port][index];
      assign window_last[port][offset] = last_q[port][index];
      assign window_data[port][offset] = data_q[port][index];
    end
  end

  function automatic logic [PORT_AW-1:0] next_port(logic [PORT_AW-1:0] port);
    return (32'(port) == N - 1) ? '0 : port + 1'b1;
  endfunction

  // A multicast cell also needs the tails of its marker queues.
  function automatic logic tails_open(held_t held);
    logic open;
    open = tail_open_i[held.target];
    if (32'(held.target) >= 2 * MAX_MODULES) begin
      open = open && marker_tails_open(tail_open_i, held.entry.oms & MAX_MODULES'((1 << K) - 1),
                                       held.target[0]);
    end
    return open;
  endfunction

  logic sticky_q;
  logic [PORT_AW-1:0] sticky_port_q;
  logic [PORT_AW-1:0] rr_ptr_q;
  logic sticky_next;
  logic [PORT_AW-1:0] sticky_port_next;
  logic [PORT_AW-1:0] rr_ptr_next;
  logic [N-1:0][OFFSET_W-1:0] pops;
  logic [W-1:0] link_valid;
  logic [W-1:0][QUEUE_W-1:0] link_queue;
  rsf_queue_entry_t [W-1:0] link_entry;
  logic [N-1:0] free_valid;
  logic [N-1:0][ROW_AW-1:0] free_row;
  logic [N-1:0][LPORT_W-1:0] free_port;
  logic free_parity_error;

  always_comb begin
    logic current_valid;
    logic [PORT_AW-1:0] current;
    logic [OFFSET_W-1:0] offset;
    logic [N-1:0] port_done;
    logic [OFFSET_W-1:0] linked;
    logic found;
    logic [PORT_AW-1:0] candidate;
    logic [GROUP_AW-1:0] group;
    held_t front;
    logic pending_sticky;
    logic halt;

    current_valid = 1'b0;
    current = '0;
    found = 1'b0;
    candidate = '0;
    front = '0;
    group = '0;
    offset = '0;
    port_done = '0;
    linked = '0;
    pending_sticky = sticky_q;
    halt = 1'b0;
    pops = '0;
    link_valid = '0;
    link_queue = '0;
    link_entry = '0;
    free_valid = '0;
    free_row = '0;
    free_port = '0;
    free_parity_error = 1'b0;
    rr_ptr_next = rr_ptr_q;
    sticky_next = sticky_q;
    sticky_port_next = sticky_port_q;

    for (int unsigned slot = 0; slot < W; slot++) begin
      // pick a port
      if (active && !current_valid && !halt) begin
        if (pending_sticky) begin
          current = sticky_port_q;
          current_valid = 1'b1;
          pending_sticky = 1'b0;
        end else begin
          found = 1'b0;
          candidate = rr_ptr_next;
          for (int unsigned step = 0; step < N; step++) begin
            if (!found && ready[candidate] != '0 && !port_done[candidate]) begin
              found = 1'b1;
              current = candidate;
            end
            candidate = next_port(candidate);
          end
          current_valid = found;
          if (found) begin
            rr_ptr_next = next_port(current);
          end
        end
        offset = '0;
      end

      // one cell of that port
      if (current_valid) begin
        front = window_data[current][32'(offset)%W];
        group = front.entry.addr[ROW_AW+:GROUP_AW];
        if (window_free[current][32'(offset)%W]) begin
          if (!free_busy_i[32'(group)%N] && !free_valid[32'(group)%N]) begin
            free_valid[32'(group)%N] = 1'b1;
            free_row[32'(group)%N] = front.entry.addr[ROW_AW-1:0];
            free_port[32'(group)%N] = LPORT_W'(current);
            free_parity_error = free_parity_error || !entry_ok(front.entry);
            pops[current] = pops[current] + 1'b1;
            offset = offset + 1'b1;
          end else begin
            port_done[current] = 1'b1;
            current_valid = 1'b0;
          end
        end else if (!tails_open(front)) begin
          // A packet that is partly linked stops the step, so that no other packet enters
          // its queues before its last cell.
          halt = sticky_next && sticky_port_next == current;
          port_done[current] = 1'b1;
          current_valid = 1'b0;
        end else begin
          link_valid[32'(linked)%W] = 1'b1;
          link_queue[32'(linked)%W] = front.target;
          link_entry[32'(linked)%W] = front.entry;
          linked = linked + 1'b1;
          pops[current] = pops[current] + 1'b1;
          offset = offset + 1'b1;
          sticky_next = !window_last[current][(32'(offset)-1)%W];
          sticky_port_next = current;
          if (window_last[current][(32'(offset)-1)%W]) begin
            port_done[current] = 1'b1;
            current_valid = 1'b0;
          end
        end
        if (current_valid && HELD_W'(offset) == ready[current]) begin
          port_done[current] = 1'b1;
          current_valid = 1'b0;
        end
      end
    end
  end

  // STATE UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q        <= '0;
      tail_q        <= '0;
      held_q        <= '0;
      open_q        <= '0;
      expect_q      <= '0;
      dropping_q    <= '0;
      free_q        <= '0;
      last_q        <= '0;
      sticky_q      <= 1'b0;
      sticky_port_q <= '0;
      rr_ptr_q      <= '0;
    end else begin
      sticky_q      <= sticky_next;
      sticky_port_q <= sticky_port_next;
      rr_ptr_q      <= rr_ptr_next;
      for (int unsigned port = 0; port < N; port++) begin
        head_q[port] <= head_q[port] + ptr_t'(pops[port]);
        held_q[port] <= held_q[port] + count_t'(arrive[port]) - count_t'(pops[port]);
        dropping_q[port] <= dropping_next[port];
        if (arrive[port]) begin
          tail_q[port] <= tail_q[port] + 1'b1;
          expect_q[port] <= arrive_seg[port].index + 1'b1;
          if (self_free[port] || close[port]) begin
            open_q[port] <= '0;
          end else if (cut[port]) begin
            open_q[port] <= count_t'(1);
          end else begin
            open_q[port] <= open_q[port] + 1'b1;
          end
          // A cut frees the open cells, which sit just below the tail.
          for (int unsigned index = 0; index < DEPTH; index++) begin
            if (cut[port] && ptr_t'(tail_q[port] - ptr_t'(index)) != '0
                && HELD_W'(ptr_t'(tail_q[port] - ptr_t'(index))) <= open_q[port]) begin
              free_q[port][index] <= 1'b1;
            end
          end
          free_q[port][tail_q[port]] <= self_free[port];
          last_q[port][tail_q[port]] <= close[port];
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned port = 0; port < N; port++) begin
      if (arrive[port]) begin
        data_q[port][tail_q[port]] <= arrive_data[port];
      end
    end
  end

  // OUTPUTS
  logic [CELLS_W-1:0] held_total;
  logic [  ENQ_W-1:0] discards;
  logic [NUM_CLASSES-1:0][CELLS_W-1:0] closed_mcast;

  always_comb begin
    held_total = '0;
    discards = '0;
    closed_mcast = '0;
    for (int unsigned port = 0; port < N; port++) begin
      held_total = held_total + CELLS_W'(held_q[port]);
      discards = discards + ENQ_W'(count_event[port]);
      if (close[port] && arrive_data[port].target >= QUEUE_W'(2 * MAX_MODULES)) begin
        closed_mcast[arrive_data[port].target[0]] = closed_mcast[arrive_data[port].target[0]]
            + (cut[port] ? CELLS_W'(1) : CELLS_W'(open_q[port]) + 1'b1);
      end
    end
  end

  assign link_valid_o = link_valid;
  assign link_queue_o = link_queue;
  assign link_entry_o = link_entry;
  assign free_valid_o = free_valid;
  assign free_row_o = free_row;
  assign free_port_o = free_port;

  // PLACEMENT ROOM
  // Closed cells can wait for a full tail, so placement holds a port's next cell unless the
  // store keeps room for it and for one cell already on its way.
  for (genvar port = 0; port < N; port++) begin : g_room
    assign room_o[port] = 32'(held_q[port]) + 2 <= DEPTH;
  end
  assign closed_mcast_o = closed_mcast;
  assign held_cells_o = held_total;
  assign discards_o = discards;
  assign parity_error_o = free_parity_error;

  // The packet number and the byte count of the last cell play no part here.
  logic unused_seg;
  always_comb begin
    unused_seg = 1'b0;
    for (int unsigned slot = 0; slot < W; slot++) begin
      unused_seg = unused_seg ^ (^in_seg_i[slot].packet) ^ (^in_seg_i[slot].last_bytes)
                 ^ (^in_seg_i[slot].unused);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);
  for (genvar port = 0; port < N; port++) begin : g_checks
    a_room :
    assert property (arrive[port] |-> 32'(held_q[port]) < DEPTH);
    a_open_within_held :
    assert property (open_q[port] <= held_q[port]);
    a_open_bound :
    assert property (32'(open_q[port]) <= MAX_CELLS_PKT);
    a_tail :
    assert property (ptr_t'(head_q[port] + ptr_t'(held_q[port])) == tail_q[port]);
  end
  a_one_cell_per_port :
  assert property (32'($countones(in_valid_i)) == 32'($countones(arrive)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
