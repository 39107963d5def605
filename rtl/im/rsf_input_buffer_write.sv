// Write placement of an input buffer: cell intake, group choice and the free-row lists.
module rsf_input_buffer_write
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    localparam int unsigned N        = CFG.ports_per_module,
    localparam int unsigned ROWS     = CFG.ib_cells / CFG.ports_per_module,
    localparam int unsigned ROW_AW   = $clog2(ROWS),
    localparam int unsigned FREE_W   = $clog2(ROWS + 1),
    localparam int unsigned WRITES_W = $clog2(WRITES_PER_CYCLE + 1)
) (
    input  logic                                                 clk_i,
    input  logic                                                 rst_ni,
    input  logic             [                 1:0]              phase_i,
    input  logic                                                 decide_i,
    // ingress ports
    input  logic             [               N-1:0]              cell_valid_i,
    input  rsf_cell_meta_t   [               N-1:0]              cell_meta_i,
    output logic             [               N-1:0]              cell_ready_o,
    input  logic             [       IM_QUEUES-1:0]              tail_open_i,
    input  logic             [       IM_QUEUES-1:0]              tail_open_next_i,
    input  logic             [               N-1:0]              hold_room_i,  // packet build
    // groups
    input  logic             [               N-1:0]              read_busy_i,
    input  logic             [               N-1:0]              free_push_i,
    input  logic             [               N-1:0][ ROW_AW-1:0] free_row_i,
    output logic             [               N-1:0]              start_valid_o,
    output logic             [               N-1:0][LPORT_W-1:0] start_port_o,
    output logic             [               N-1:0][ ROW_AW-1:0] start_row_o,
    output logic             [               N-1:0][ FREE_W-1:0] open_rows_o,
    output logic             [               N-1:0][ FREE_W-1:0] free_rows_o,
    // queues
    output logic             [WRITES_PER_CYCLE-1:0]              enq_valid_o,
    output logic             [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] enq_queue_o,
    output rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]              enq_entry_o,
    // events
    output logic             [        WRITES_W-1:0]              written_o,  // linked this cycle
    output logic             [               N-1:0]              drop_o,
    output logic                                                 dropped_o,
    output logic                                                 parity_error_o
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned QUEUES = im_queues(CFG);
  localparam int unsigned GROUP_AW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned WAIT_W = 3;
  localparam int unsigned RANK_W = $clog2(2 * N + 1);
  // A cell that still finds no group after this many decision cycles is dropped.
  localparam logic [WAIT_W-1:0] DROP_WAIT = WAIT_W'(4);
  // The preferred group may have this many rows fewer than the emptiest one.
  localparam int unsigned PREFER_SLACK = 8;
  localparam logic [FREE_W-1:0] ROW_LIMIT = FREE_W'(ROWS);

  typedef logic [ROW_AW:0] free_entry_t;

  // DECISION CYCLES
  // Decisions in phases 3, 0 and 1 start writes in phases 0, 1 and 2. Window cycle 0 (phase 3)
  // is left to reads because its read starts are only known at the end of phase 2. decide_i
  // comes from a register, so the freeze and the phase do not enter the placement logic.
  logic decide;

  assign decide = decide_i;

  // INTAKE
  // The meta of every presented cell is registered, so the placement starts from flops and not
  // from cell_meta_i. A port holds its cell until it is taken, so a cell presented and not
  // taken in the previous cycle is still there with the same meta. A new cell therefore joins
  // the decisions one cycle after it is presented.
  logic [N-1:0] seen_q;  // presented and not taken in the previous cycle
  logic [N-1:0][QUEUE_W-1:0] queue_q;
  logic [N-1:0][MAX_MODULES-1:0] oms_q;  // multicast OM set
  logic [N-1:0] cls_q;
  logic [N-1:0] tails_open_q;
  logic [N-1:0] take_q;

  function automatic logic [QUEUE_W-1:0] cell_queue(logic mcast, logic cls,
                                                    logic [MOD_W-1:0] dest_om);
    if (mcast) begin
      return QUEUE_W'(mq_index(32'(cls)));
    end
    return QUEUE_W'(uq_index(32'(dest_om), 32'(cls)));
  endfunction

  function automatic logic [MAX_MODULES-1:0] cell_oms(logic mcast,
                                                     logic [MAX_PORTS-1:0] port_map);
    logic [MAX_MODULES-1:0] oms;
    oms = '0;
    for (int unsigned om = 0; om < K; om++) begin
      oms[om] = mcast && port_map[om*N+:N] != '0;
    end
    return oms;
  endfunction

  // Tail flags of the next cycle, looked up for the registered meta
  logic [N-1:0][QUEUE_W-1:0] meta_queue;
  logic [N-1:0][MAX_MODULES-1:0] meta_oms;
  logic [N-1:0] meta_tails_open;

  for (genvar port = 0; port < N; port++) begin : g_intake
    assign meta_queue[port] = cell_queue(cell_meta_i[port].mcast, cell_meta_i[port].cls,
                                         cell_meta_i[port].dest_om);
    assign meta_oms[port] = cell_oms(cell_meta_i[port].mcast, cell_meta_i[port].port_map);
    assign meta_tails_open[port] = tail_open_next_i[meta_queue[port]]
        && marker_tails_open(tail_open_next_i, meta_oms[port], cell_meta_i[port].cls);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q       <= '0;
      queue_q      <= '0;
      oms_q        <= '0;
      cls_q        <= '0;
      tails_open_q <= '1;
    end else begin
      seen_q       <= cell_valid_i & ~take_q;
      queue_q      <= meta_queue;
      oms_q        <= meta_oms;
      tails_open_q <= meta_tails_open;
      for (int unsigned port = 0; port < N; port++) begin
        cls_q[port] <= cell_meta_i[port].cls;
      end
    end
  end

  // PENDING CELLS
  logic [N-1:0] taken_q;
  logic [N-1:0][WAIT_W-1:0] wait_q;
  logic [N-1:0] pending;
  logic [N-1:0] port_open;
  logic [N-1:0] held_q;  // waited for a tail to open
  logic [N-1:0] drop_now;
  logic [N-1:0] old_request;
  logic [N-1:0] young_request;
  logic [N-1:0] port_moved;

  for (genvar port = 0; port < N; port++) begin : g_pending
    assign pending[port] = seen_q[port] && !taken_q[port];
    assign drop_now[port] = decide && pending[port] && port_open[port]
                         && wait_q[port] >= DROP_WAIT && !port_moved[port];
    assign old_request[port] = decide && pending[port] && port_open[port]
                            && (wait_q[port] != '0 || held_q[port]);
    assign young_request[port] = decide && pending[port] && port_open[port]
                              && wait_q[port] == '0 && !held_q[port];
  end

  // PREFERRED GROUPS
  // The group after the one used by the previous cell of the same queue. It is looked up for
  // every port before the movers are ranked, to keep the lookup off the placement.
  logic [QUEUES-1:0][GROUP_AW-1:0] last_group_q;
  logic [N-1:0][QUEUE_W-1:0] port_queue;
  logic [N-1:0][GROUP_AW-1:0] port_preferred;
  logic [N-1:0][MAX_MODULES-1:0] port_oms;  // multicast OM set

  function automatic logic [GROUP_AW-1:0] next_group(logic [GROUP_AW-1:0] group);
    return (32'(group) == N - 1) ? '0 : group + 1'b1;
  endfunction

  assign port_queue = queue_q;
  assign port_oms = oms_q;

  for (genvar port = 0; port < N; port++) begin : g_preferred
    assign port_preferred[port] = next_group(last_group_q[queue_place(CFG, 32'(port_queue[port]))]);
  end

  // TAIL ROOM
  // A cell moves only when the tails of its queue and of its marker queues are open. The page
  // RAM takes 32 entries a slot and eight multicast cells to every OM bring 72, so without this
  // hold a backlogged tail overflows. A held cell does not count toward the drop and goes
  // first once it may move. The tail flags are looked up a cycle early from the queues' next
  // flags, which gives exactly the lookup of tail_open_i in this cycle (a_tails_ahead).
  for (genvar port = 0; port < N; port++) begin : g_open
    assign port_open[port] = tails_open_q[port] && hold_room_i[port];
  end

  // GROUP RANKING
  logic [N-1:0][FREE_W-1:0] free_rows_q;
  logic [N-1:0] available;
  logic [N-1:0][N-1:0] better;
  logic [N-1:0] within_slack;

  for (genvar group = 0; group < N; group++) begin : g_rank
    assign available[group] = decide && !read_busy_i[group] && free_rows_q[group] != '0;
    for (genvar other = 0; other < N; other++) begin : g_pair
      assign better[group][other] = (free_rows_q[other] > free_rows_q[group])
          || (free_rows_q[other] == free_rows_q[group] && other < group);
    end
  end

  for (genvar group = 0; group < N; group++) begin : g_slack
    logic [N-1:0] far_above;  // groups with more than PREFER_SLACK rows more

    for (genvar other = 0; other < N; other++) begin : g_pair
      assign far_above[other] = 32'(free_rows_q[other]) > 32'(free_rows_q[group]) + PREFER_SLACK;
    end

    assign within_slack[group] = (available & far_above) == '0;
  end

  // The preferred group is checked for every port before the movers are picked, which keeps
  // the group lookup off the mover select.
  logic [N-1:0] port_prefer_ok;

  for (genvar port = 0; port < N; port++) begin : g_prefer
    assign port_prefer_ok[port] = available[port_preferred[port]]
                               && within_slack[port_preferred[port]];
  end

  // MOVERS
  // Cells that waited go first, then new ones, each in port order. The first WRITES_PER_CYCLE
  // of them move in this cycle if groups allow.
  logic [N-1:0][RANK_W-1:0] port_rank;
  logic [WRITES_PER_CYCLE-1:0] mover_valid;
  logic [WRITES_PER_CYCLE-1:0][LPORT_W-1:0] mover_port;
  logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] mover_queue;
  logic [WRITES_PER_CYCLE-1:0][GROUP_AW-1:0] mover_preferred;
  logic [WRITES_PER_CYCLE-1:0][MAX_MODULES-1:0] mover_oms;
  logic [WRITES_PER_CYCLE-1:0] mover_prefer_ok;

  always_comb begin
    logic [N-1:0] below;
    for (int unsigned port = 0; port < N; port++) begin
      below = N'((1 << port) - 1);
      if (young_request[port]) begin
        port_rank[port] = RANK_W'($countones(old_request))
                        + RANK_W'($countones(young_request & below));
      end else begin
        port_rank[port] = RANK_W'($countones(old_request & below));
      end
    end
    mover_valid = '0;
    mover_port  = '0;
    mover_queue = '0;
    mover_preferred = '0;
    mover_oms = '0;
    mover_prefer_ok = '0;
    for (int unsigned port = 0; port < N; port++) begin
      if ((old_request[port] || young_request[port]) && 32'(port_rank[port]) < WRITES_PER_CYCLE)
      begin
        mover_valid[32'(port_rank[port])%WRITES_PER_CYCLE] = 1'b1;
        mover_port[32'(port_rank[port])%WRITES_PER_CYCLE] = LPORT_W'(port);
        mover_queue[32'(port_rank[port])%WRITES_PER_CYCLE] = port_queue[port];
        mover_preferred[32'(port_rank[port])%WRITES_PER_CYCLE] = port_preferred[port];
        mover_oms[32'(port_rank[port])%WRITES_PER_CYCLE] = port_oms[port];
        mover_prefer_ok[32'(port_rank[port])%WRITES_PER_CYCLE] = port_prefer_ok[port];
      end
    end
  end

  // PLACEMENT
  // First the preferred group, when it is close to the emptiest. The other movers take the
  // remaining groups in order of free rows.
  logic [WRITES_PER_CYCLE-1:0] prefer_ok;
  logic [WRITES_PER_CYCLE-1:0] first_granted;
  logic [WRITES_PER_CYCLE-1:0][GROUP_AW-1:0] first_group;
  logic [WRITES_PER_CYCLE-1:0] mover_granted;
  logic [WRITES_PER_CYCLE-1:0][GROUP_AW-1:0] mover_group;
  logic [N-1:0] group_taken;
  logic [N-1:0] group_left;
  logic [N-1:0][RANK_W-1:0] group_rank;

  // A preferred group goes to the first mover that can take it, so the movers are resolved in
  // parallel rather than one after the other.
  always_comb begin
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      prefer_ok[slot] = mover_valid[slot] && mover_prefer_ok[slot];
    end
    group_taken = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      first_granted[slot] = prefer_ok[slot];
      for (int unsigned earlier = 0; earlier < slot; earlier++) begin
        if (prefer_ok[earlier] && mover_preferred[earlier] == mover_preferred[slot]) begin
          first_granted[slot] = 1'b0;
        end
      end
      first_group[slot] = first_granted[slot] ? mover_preferred[slot] : '0;
      if (prefer_ok[slot]) begin
        group_taken[mover_preferred[slot]] = 1'b1;
      end
    end
  end

  // Rank of the groups left, shared by the movers of the second pass
  always_comb begin
    group_left = available & ~group_taken;
    for (int unsigned group = 0; group < N; group++) begin
      group_rank[group] = RANK_W'($countones(better[group] & group_left));
    end
  end

  always_comb begin
    logic [RANK_W-1:0] wanted;
    wanted = '0;
    mover_granted = first_granted;
    mover_group = first_group;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (mover_valid[slot] && !first_granted[slot]) begin
        for (int unsigned group = 0; group < N; group++) begin
          if (group_left[group] && group_rank[group] == wanted) begin
            mover_granted[slot] = 1'b1;
            mover_group[slot] = GROUP_AW'(group);
          end
        end
        wanted = wanted + 1'b1;
      end
    end
  end

  // FREE ROWS
  // Rows are handed out by a counter after reset, then from the FIFO of freed rows. A placed
  // cell takes its row in the next cycle, when its write starts and its entry is linked, so the
  // row hand-out and the enqueue are off the placement logic. free_rows_q counts the rows not
  // yet claimed, which the next decision needs at once.
  logic [N-1:0][FREE_W-1:0] init_row_q;
  logic [N-1:0] group_write;
  logic [N-1:0][LPORT_W-1:0] group_port;
  logic [N-1:0] start_valid_q;
  logic [N-1:0][LPORT_W-1:0] start_port_q;
  logic [N-1:0] from_init;
  logic [N-1:0] fifo_pop;
  logic [N-1:0] fifo_valid;
  free_entry_t [N-1:0] fifo_head;
  logic [N-1:0][ROW_AW-1:0] group_row;
  logic [N-1:0] fifo_parity_error;
  logic free_parity_error_q;
  logic [N-1:0][FREE_W-1:0] fifo_count;
  logic [N-1:0] unused_push_ready;

  always_comb begin
    group_write = '0;
    group_port  = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (mover_granted[slot]) begin
        group_write[mover_group[slot]] = 1'b1;
        group_port[mover_group[slot]]  = mover_port[slot];
      end
    end
  end

  for (genvar group = 0; group < N; group++) begin : g_free
    free_entry_t push_entry;

    assign from_init[group] = init_row_q[group] < ROW_LIMIT;
    assign fifo_pop[group] = start_valid_q[group] && !from_init[group];
    assign group_row[group] = from_init[group] ? init_row_q[group][ROW_AW-1:0]
                                               : fifo_head[group][ROW_AW-1:0];
    assign fifo_parity_error[group] = fifo_pop[group] && ^fifo_head[group] != 1'b0;
    assign free_rows_o[group] = ROW_LIMIT - init_row_q[group] + fifo_count[group];
    assign push_entry = {^free_row_i[group], free_row_i[group]};

    rsf_fifo #(
        .T    (free_entry_t),
        .DEPTH(ROWS)
    ) u_free_rows (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .push_valid_i(free_push_i[group]),
        .push_ready_o(unused_push_ready[group]),
        .push_data_i (push_entry),
        .pop_valid_o (fifo_valid[group]),
        .pop_ready_i (fifo_pop[group]),
        .pop_data_o  (fifo_head[group]),
        .count_o     (fifo_count[group])
    );
  end

  // A bad row is reported a cycle after its pop, because the head read and its parity tree leave
  // no time for the output. Rows are sealed at the push, so only an upset can fail this check.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_parity_error_q <= 1'b0;
    end else begin
      free_parity_error_q <= fifo_parity_error != '0;
    end
  end

  // ENQUEUE
  logic [WRITES_PER_CYCLE-1:0] link_valid_q;
  logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] link_queue_q;
  logic [WRITES_PER_CYCLE-1:0][GROUP_AW-1:0] link_group_q;
  logic [WRITES_PER_CYCLE-1:0][LPORT_W-1:0] link_port_q;
  logic [WRITES_PER_CYCLE-1:0][MAX_MODULES-1:0] link_oms_q;  // multicast OM set

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_valid_q <= '0;
      link_queue_q <= '0;
      link_group_q <= '0;
      link_port_q  <= '0;
      link_oms_q   <= '0;
    end else begin
      link_valid_q <= mover_granted;
      link_queue_q <= mover_queue;
      link_group_q <= mover_group;
      link_port_q  <= mover_port;
      link_oms_q   <= mover_oms;
    end
  end

  always_comb begin
    rsf_queue_entry_t entry;
    enq_valid_o = link_valid_q;
    enq_queue_o = link_queue_q;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      entry = '0;
      entry.oms = link_oms_q[slot];
      entry.lport = link_port_q[slot];
      entry.addr = CELL_ADDR_W'({link_group_q[slot], group_row[link_group_q[slot]]});
      enq_entry_o[slot] = seal_entry(entry);
    end
  end

  // STATE
  logic [N-1:0] drop_q;
  logic dropped_q;  // any drop, on its own flop for the port
  logic [N-1:0][FREE_W-1:0] rows_kept;
  logic [N-1:0][FREE_W-1:0] rows_claimed;

  // Both counts of unclaimed rows are formed ahead of the placement, which then only selects.
  for (genvar group = 0; group < N; group++) begin : g_rows
    assign rows_kept[group] = free_rows_q[group] + FREE_W'(free_push_i[group]);
    assign rows_claimed[group] = free_rows_q[group] + FREE_W'(free_push_i[group]) - 1'b1;
  end

  always_comb begin
    port_moved = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (mover_granted[slot]) begin
        port_moved[32'(mover_port[slot])%N] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q       <= '0;
      wait_q        <= '0;
      take_q        <= '0;
      drop_q        <= '0;
      dropped_q     <= 1'b0;
      held_q        <= '0;
      start_valid_q <= '0;
      start_port_q  <= '0;
      last_group_q  <= '0;
      init_row_q    <= '0;
      free_rows_q   <= {N{ROW_LIMIT}};
    end else begin
      take_q        <= port_moved | drop_now;
      drop_q        <= drop_now;
      dropped_q     <= drop_now != '0;
      start_valid_q <= group_write;
      start_port_q  <= group_port;
      for (int unsigned port = 0; port < N; port++) begin
        if (phase_i == 2'd2) begin
          taken_q[port] <= 1'b0;
        end else if (port_moved[port] || drop_now[port]) begin
          taken_q[port] <= 1'b1;
        end
        if (!pending[port] || port_moved[port] || drop_now[port]) begin
          wait_q[port] <= '0;
          held_q[port] <= 1'b0;
        end else if (decide && port_open[port]) begin
          wait_q[port] <= wait_q[port] + 1'b1;
        end else if (decide) begin
          held_q[port] <= 1'b1;
        end
      end
      for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
        if (mover_granted[slot]) begin
          last_group_q[queue_place(CFG, 32'(mover_queue[slot]))] <= mover_group[slot];
        end
      end
      for (int unsigned group = 0; group < N; group++) begin
        if (start_valid_q[group] && from_init[group]) begin
          init_row_q[group] <= init_row_q[group] + 1'b1;
        end
        free_rows_q[group] <= group_write[group] ? rows_claimed[group] : rows_kept[group];
      end
    end
  end

  // OUTPUTS
  assign cell_ready_o = take_q;
  assign start_valid_o = start_valid_q;
  assign start_port_o = start_port_q;
  assign start_row_o = group_row;
  assign open_rows_o = free_rows_q;
  assign drop_o = drop_q;
  assign dropped_o = dropped_q;
  assign parity_error_o = free_parity_error_q;

  always_comb begin
    written_o = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      written_o = written_o + WRITES_W'(link_valid_q[slot]);
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar group = 0; group < N; group++) begin : g_checks
    a_free_list_count :
    assert property (free_rows_q[group] + FREE_W'(start_valid_q[group]) == free_rows_o[group]);
    a_pop_has_row :
    assert property (fifo_pop[group] |-> fifo_valid[group]);
    a_no_write_over_read :
    assert property (group_write[group] |-> !read_busy_i[group]);
  end

  for (genvar port = 0; port < N; port++) begin : g_port_checks
    a_tails_ahead :
    assert property (tails_open_q[port] == (tail_open_i[queue_q[port]]
        && marker_tails_open(tail_open_i, oms_q[port], cls_q[port])));
    // The intake registers rely on the port holding its cell until it is taken.
    a_cell_held :
    assert property (seen_q[port] |-> cell_valid_i[port]
        && queue_q[port] == cell_queue(cell_meta_i[port].mcast, cell_meta_i[port].cls,
                                       cell_meta_i[port].dest_om)
        && oms_q[port] == cell_oms(cell_meta_i[port].mcast, cell_meta_i[port].port_map)
        && cls_q[port] == cell_meta_i[port].cls);
  end

  a_one_take_per_frame :
  assert property ((take_q & taken_q) == take_q);
  // A drop is the last resort: every group that could start a write this cycle was used, or
  // the movers of the cycle were all placed.
  a_drop_last_resort :
  assert property (drop_now != '0 |-> (available & ~group_write) == '0 || mover_granted == '1);
  a_ready_on_valid :
  assert property (cell_ready_o == (cell_ready_o & cell_valid_i));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
