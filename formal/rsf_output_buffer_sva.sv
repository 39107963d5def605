// Output buffer row and copy accounting for the formal proof and the output buffer testbench.
module rsf_output_buffer_sva
  import rsf_pkg::*;
#(
    parameter  bit          PACKET       = 1'b0,
    parameter  int unsigned G            = 4,
    parameter  int unsigned N            = 4,
    parameter  int unsigned CAPACITY     = 32,
    parameter  int unsigned START_W      = 16,
    parameter  int unsigned PORT_LSB     = 3,
    parameter  int unsigned ROW_LSB      = 8,
    localparam int unsigned ROWS         = CAPACITY / G,
    localparam int unsigned ROW_ADDR_W   = $clog2(ROWS),
    localparam int unsigned ADDR_W       = $clog2(CAPACITY),
    localparam int unsigned PORT_IW      = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned FREE_W       = $clog2(ROWS + 1),
    localparam int unsigned CELL_COUNT_W = $clog2(CAPACITY) + 1,
    localparam int unsigned CLASSES      = 2,
    localparam int unsigned PAGES        = CAPACITY / PAGE_CELLS + 4,
    localparam int unsigned PAGE_ID_W    = $clog2(PAGES),
    localparam int unsigned SLOT_W       = $clog2(PAGE_CELLS),
    localparam int unsigned ENTRY_W      = ADDR_W + 1,
    localparam int unsigned REF_W        = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic                                                 frozen_i,
    input logic [       1:0]                                    phase_i,
    input logic [     G-1:0][     FREE_W-1:0]                   row_count_i,
    input logic [     N-1:0][    CLASSES-1:0][CELL_COUNT_W-1:0] queue_count_i,
    input logic [     N-1:0][    CLASSES-1:0][           G-1:0] append_i,
    input logic [     N-1:0][    CLASSES-1:0][           G-1:0] append_flip_i,
    input logic [     N-1:0][    CLASSES-1:0]                   dequeue_i,
    input logic [     N-1:0][    CLASSES-1:0]                   head_ready_i,
    input logic [     N-1:0][    CLASSES-1:0][      ADDR_W-1:0] head_addr_i,
    input logic [     N-1:0][    CLASSES-1:0]                   head_parity_ok_i,
    input logic [     G-1:0]                                    write_start_i,
    input logic [     G-1:0][ ROW_ADDR_W-1:0]                   write_row_i,
    input logic [     G-1:0][          N-1:0]                   write_ports_i,
    input logic [     N-1:0]                                    read_taken_i,
    input logic [     N-1:0]                                    release_taken_i,
    input logic [ADDR_W-1:0]                                    read_addr_i     [N],
    input logic [ADDR_W-1:0]                                    release_addr_i  [N],
    input logic [     G-1:0][SLOT_CYCLES-1:0]                   plan_busy_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0][     START_W-1:0] plan_read_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0]                   active_busy_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0][     START_W-1:0] active_read_i,
    input logic [     G-1:0]                                    next_read_i,
    input logic [     G-1:0][ ROW_ADDR_W-1:0]                   next_row_i,
    input logic [     G-1:0]                                    read_start_i,
    input logic [     G-1:0][ ROW_ADDR_W-1:0]                   read_row_i,
    input logic [     G-1:0][    START_W-1:0]                   start_i,
    input logic [     G-1:0]                                    row_free_i
);

  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned SUM_W = $clog2(CAPACITY * N + 1) + 2;  // sums kept narrow for the solver

  typedef logic [SUM_W-1:0] sum_t;

  // The start record type is local to the buffer, so its fields are taken at PORT_LSB and
  // ROW_LSB.
  logic [G-1:0][PORT_IW-1:0] read_port;

  for (genvar g = 0; g < G; g++) begin : g_start
    assign read_port[g] = start_i[g][PORT_LSB+:PORT_IW];
  end

  // A dequeue that passes parity hands the copy on: in the cell build to a read of the same
  // plan, in the packet build to a descriptor. The packet build takes it back with a read or
  // release by address.
  logic [N-1:0] handed;
  logic [N-1:0][1:0] taken;
  int unsigned taken_total;

  always_comb begin
    taken_total = 0;
    for (int p = 0; p < N; p++) begin
      handed[p] = (dequeue_i[p] & head_parity_ok_i[p]) != '0;
      taken[p]  = PACKET ? 2'(read_taken_i[p]) + 2'(release_taken_i[p]) : 2'(handed[p]);
      taken_total += 32'(taken[p]);
    end
  end

  // ---------------------------------------------------------------- COPIES PER ROW AND PORT
  // A bit is set when a write joins the row to a port queue and cleared when that port's read
  // of the row starts. A row is in use while any of its bits is set. A copy is queued from its
  // write to its dequeue, in the class, page and slot where the queue stored it.
  logic [G-1:0][ROWS-1:0][N-1:0] copy_q;
  logic [G-1:0][ROWS-1:0][N-1:0] queued_q;
  logic [G-1:0][ROWS-1:0][N-1:0] cls_q;
  logic [G-1:0][ROWS-1:0][N-1:0][PAGE_ID_W-1:0] page_q;
  logic [G-1:0][ROWS-1:0][N-1:0][SLOT_W-1:0] slot_q;
  logic [G-1:0][ROWS-1:0][N-1:0] given_q;  // with a descriptor, not yet read or released
  logic [CELL_COUNT_W-1:0] pending_q;  // reads planned and not yet started
  logic [N-1:0][CELL_COUNT_W-1:0] port_pending_q;
  logic [N-1:0][CELL_COUNT_W-1:0] port_given_q;
  logic tainted_q;  // a queue entry was stored with its parity flipped

  // Where each queue puts the entry appended by each group
  logic [N-1:0][CLASSES-1:0][G-1:0][PAGE_ID_W-1:0] append_page;
  logic [N-1:0][CLASSES-1:0][G-1:0][SLOT_W-1:0] append_slot;

  for (genvar p = 0; p < N; p++) begin : g_append_place
    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      assign append_page[p][c] = g_port_queues[p].g_class[c].u_queue.u_queue_sva.append_page;
      assign append_slot[p][c] = g_port_queues[p].g_class[c].u_queue.u_queue_sva.append_slot;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q         <= '0;
      queued_q       <= '0;
      cls_q          <= '0;
      page_q         <= '0;
      slot_q         <= '0;
      given_q        <= '0;
      pending_q      <= '0;
      port_pending_q <= '0;
      port_given_q   <= '0;
      tainted_q      <= 1'b0;
    end else begin
      for (int g = 0; g < G; g++) begin
        for (int p = 0; p < N; p++) begin
          if (read_start_i[g] && 32'(read_port[g]) == p) copy_q[g][read_row_i[g]][p] <= 1'b0;
          for (int c = 0; c < CLASSES; c++) begin
            if (append_i[p][c][g]) begin
              copy_q[g][write_row_i[g]][p]   <= 1'b1;
              queued_q[g][write_row_i[g]][p] <= 1'b1;
              cls_q[g][write_row_i[g]][p]    <= 1'(c);
              page_q[g][write_row_i[g]][p]   <= append_page[p][c][g];
              slot_q[g][write_row_i[g]][p]   <= append_slot[p][c][g];
            end
          end
        end
      end
      for (int p = 0; p < N; p++) begin
        for (int c = 0; c < CLASSES; c++) begin
          if (dequeue_i[p][c]) begin
            queued_q[head_addr_i[p][c][ADDR_W-1-:GROUP_IW]][head_addr_i[p][c][ROW_ADDR_W-1:0]][p]
                <= 1'b0;
            if (PACKET && head_parity_ok_i[p][c]) begin
              given_q[head_addr_i[p][c][ADDR_W-1-:GROUP_IW]][head_addr_i[p][c][ROW_ADDR_W-1:0]][p]
                  <= 1'b1;
            end
          end
        end
        if (read_taken_i[p]) begin
          given_q[read_addr_i[p][ADDR_W-1-:GROUP_IW]][read_addr_i[p][ROW_ADDR_W-1:0]][p] <= 1'b0;
        end
        if (release_taken_i[p]) begin
          given_q[release_addr_i[p][ADDR_W-1-:GROUP_IW]][release_addr_i[p][ROW_ADDR_W-1:0]][p]
              <= 1'b0;
        end
      end
      pending_q <= pending_q + CELL_COUNT_W'(taken_total) - CELL_COUNT_W'($countones(read_start_i));
      for (int p = 0; p < N; p++) begin
        int unsigned started;
        started = 0;
        for (int g = 0; g < G; g++) started += 32'(read_start_i[g] && 32'(read_port[g]) == p);
        port_pending_q[p] <= port_pending_q[p] + CELL_COUNT_W'(taken[p]) - CELL_COUNT_W'(started);
        port_given_q[p] <= PACKET ? port_given_q[p] + CELL_COUNT_W'(handed[p])
            - CELL_COUNT_W'(taken[p]) : '0;
      end
      if (append_flip_i != '0) tainted_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- SUMS
  sum_t free_rows;
  sum_t queued;
  sum_t given;
  sum_t copies;
  sum_t rows_in_use;
  sum_t extra_copies;

  always_comb begin
    free_rows = 0;
    for (int g = 0; g < G; g++) free_rows += sum_t'(row_count_i[g]);
    queued = 0;
    given  = 0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < CLASSES; c++) queued += sum_t'(queue_count_i[p][c]);
      given += sum_t'(port_given_q[p]);
    end
    copies       = 0;
    rows_in_use  = 0;
    extra_copies = 0;
    for (int g = 0; g < G; g++) begin
      for (int r = 0; r < ROWS; r++) begin
        sum_t held;
        held = sum_t'($countones(copy_q[g][r]));
        copies += held;
        if (held != 0) begin
          rows_in_use += 1;
          extra_copies += held - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- CONSERVATION
  // The checks stop at a freeze, because a pointer that fails parity is dequeued without a read.
  // The copies given with descriptors count in the packet build only.
  a_rows_accounted :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      sum_t'(free_rows + queued + sum_t'(pending_q) + given - extra_copies) == sum_t'(CAPACITY));

  a_rows_in_use :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      sum_t'(free_rows + rows_in_use) == sum_t'(CAPACITY));

  a_copies_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
      sum_t'(queued + sum_t'(pending_q) + given) == copies);

  // The same sums per group and per port, which also keep the bounded proof tractable.
  for (genvar p = 0; p < N; p++) begin : g_port
    sum_t port_copies;
    sum_t port_waiting;
    sum_t port_given;
    sum_t class_queued [CLASSES];

    always_comb begin
      port_copies  = 0;
      port_waiting = 0;
      port_given   = 0;
      for (int c = 0; c < CLASSES; c++) class_queued[c] = 0;
      for (int g = 0; g < G; g++) begin
        for (int r = 0; r < ROWS; r++) begin
          port_copies += sum_t'(copy_q[g][r][p]);
          port_waiting += sum_t'(copy_q[g][r][p] && !queued_q[g][r][p] && !given_q[g][r][p]);
          port_given += sum_t'(given_q[g][r][p]);
          class_queued[cls_q[g][r][p]] += sum_t'(queued_q[g][r][p]);
        end
      end
    end

    a_port_copies :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        sum_t'(sum_t'(queue_count_i[p][0]) + sum_t'(queue_count_i[p][1])
        + sum_t'(port_pending_q[p]) + sum_t'(port_given_q[p])) == port_copies);

    // Each queue holds exactly the copies queued in its class, and every other copy is given
    // with a descriptor or waits for its start.
    a_port_waiting :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
        sum_t'(port_pending_q[p]) == port_waiting && sum_t'(port_given_q[p]) == port_given);

    for (genvar c = 0; c < CLASSES; c++) begin : g_class
      a_queue_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          sum_t'(queue_count_i[p][c]) == class_queued[c]);

      // Each queue sees what its own proof assumes: a dequeue only of a ready head, and never
      // more entries than rows.
      a_queue_dequeue_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !dequeue_i[p][c] || head_ready_i[p][c]);

      a_queue_within_rows :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          sum_t'(sum_t'(queue_count_i[p][c]) + sum_t'($countones(
          append_i[p][c]
      ))) <= sum_t'(CAPACITY));

      // A queue holds rows in use only, which bounds its pages.
      a_queue_room :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
          sum_t'(sum_t'(queue_count_i[p][c]) + free_rows) <= sum_t'(CAPACITY));
    end
  end

  // ---------------------------------------------------------------- PER GROUP
  for (genvar g = 0; g < G; g++) begin : g_group
    logic [N-1:0] joined;
    logic [N-1:0] read_row_copies;

    always_comb begin
      for (int p = 0; p < N; p++) joined[p] = append_i[p][0][g] || append_i[p][1][g];
    end

    assign read_row_copies = copy_q[g][read_row_i[g]];

    a_group_rows :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        32'(row_count_i[g]) + 32'($countones(
        group_in_use(copy_q[g])
    )) == ROWS);

    // A row is written only when free, and joins one queue per port of its tag.
    a_write_free_row :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        !write_start_i[g] || copy_q[g][write_row_i[g]] == '0);

    a_write_ports :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        write_start_i[g] ? joined == write_ports_i[g] && joined != '0 : joined == '0);

    // Each copy is read once, by its own port.
    a_read_own_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        !read_start_i[g] || read_row_copies[read_port[g]]);

    // The row is freed by the read of its last copy and by no other.
    a_free_on_last_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        row_free_i[g] == (read_start_i[g] && $countones(
        read_row_copies
    ) == 1));
  end

  function automatic logic [ROWS-1:0] group_in_use(logic [ROWS-1:0][N-1:0] copies);
    logic [ROWS-1:0] in_use;
    for (int r = 0; r < ROWS; r++) in_use[r] = copies[r] != '0;
    return in_use;
  endfunction

  // ---------------------------------------------------------------- QUEUED COPIES
  // Every queued copy sits in a live entry of its queue that names its row, and every live
  // entry names a queued copy that sits there. With the page ranks of the queue checker this
  // makes the queues and the copy bits one structure, which k-induction needs.
  // These checks are generated only for the small buffers of the formal proofs.
  localparam int unsigned INDUCTION_CELLS = 64;

  if (CAPACITY <= INDUCTION_CELLS) begin : g_induction
    logic [N-1:0][CLASSES-1:0][PAGES-1:0][PAGE_CELLS-1:0] queue_live;
    logic [N-1:0][CLASSES-1:0][PAGES-1:0][PAGE_CELLS-1:0][ENTRY_W-1:0] queue_entry;

    for (genvar p = 0; p < N; p++) begin : g_queue
      for (genvar c = 0; c < CLASSES; c++) begin : g_class
        assign queue_live[p][c] = g_port_queues[p].g_class[c].u_queue.u_queue_sva.g_induction.live;
        assign queue_entry[p][c] =
            g_port_queues[p].g_class[c].u_queue.u_queue_sva.g_induction.entry;
      end
    end

    for (genvar g = 0; g < G; g++) begin : g_row_group
      for (genvar r = 0; r < ROWS; r++) begin : g_row
        localparam logic [ADDR_W-1:0] ADDR = ADDR_W'(g * ROWS + r);

        for (genvar p = 0; p < N; p++) begin : g_port
          logic [PAGE_ID_W-1:0] page;
          logic [SLOT_W-1:0] slot;
          logic live;
          logic [ENTRY_W-1:0] entry;

          assign page  = page_q[g][r][p];
          assign slot  = slot_q[g][r][p];
          assign live  = queue_live[p][cls_q[g][r][p]][page][slot];
          assign entry = queue_entry[p][cls_q[g][r][p]][page][slot];

          a_queued_copy :
          assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
              !queued_q[g][r][p] || copy_q[g][r][p] && 32'(page) < PAGES && live
              && entry == {^ADDR, ADDR});
        end
      end
    end

    for (genvar p = 0; p < N; p++) begin : g_queue_port
      for (genvar c = 0; c < CLASSES; c++) begin : g_queue_class
        for (genvar x = 0; x < PAGES; x++) begin : g_page
          for (genvar s = 0; s < PAGE_CELLS; s++) begin : g_slot
            logic live;
            logic [ADDR_W-1:0] addr;
            logic [$clog2(G)-1:0] group;
            logic [ROW_ADDR_W-1:0] row;

            assign live  = queue_live[p][c][x][s];
            assign addr  = queue_entry[p][c][x][s][ADDR_W-1:0];
            assign group = addr[ADDR_W-1-:$clog2(G)];
            assign row   = addr[ROW_ADDR_W-1:0];

            a_live_entry :
            assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
                !live || queued_q[group][row][p] && 32'(cls_q[group][row][p]) == c
                && 32'(page_q[group][row][p]) == x && 32'(slot_q[group][row][p]) == s);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- READS IN FLIGHT
  // A read is pending from its plan to its start: in the plan during phases 2 and 3, and in
  // the active window from the phase of its start. Its copy is set and no longer queued, and
  // no two pending reads of a group take the same copy.
  localparam int unsigned SLOTS = 2 * SLOT_CYCLES;

  for (genvar g = 0; g < G; g++) begin : g_pending
    logic [SLOTS-1:0] busy;
    logic [SLOTS-1:0][ROW_ADDR_W-1:0] row;
    logic [SLOTS-1:0][PORT_IW-1:0] port;

    always_comb begin
      for (int k = 0; k < SLOT_CYCLES; k++) begin
        busy[k] = active_busy_i[g][k] && k >= 32'(phase_i);
        row[k] = active_read_i[g][k][ROW_LSB+:ROW_ADDR_W];
        port[k] = active_read_i[g][k][PORT_LSB+:PORT_IW];
        busy[SLOT_CYCLES+k] = plan_busy_i[g][k] && phase_i >= 2'd2;
        row[SLOT_CYCLES+k] = plan_read_i[g][k][ROW_LSB+:ROW_ADDR_W];
        port[SLOT_CYCLES+k] = plan_read_i[g][k][PORT_LSB+:PORT_IW];
      end
    end

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_pending_copy :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          !busy[k] || 32'(port[k]) < N && copy_q[g][row[k]][port[k]]
          && !queued_q[g][row[k]][port[k]] && !given_q[g][row[k]][port[k]]);

      for (genvar j = k + 1; j < SLOTS; j++) begin : g_other
        a_pending_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
            !(busy[k] && busy[j]) || row[k] != row[j] || port[k] != port[j]);
      end
    end
  end

  // A copy given with a descriptor has left its queue. The cell build gives none.
  a_given_packet_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      PACKET || given_q == '0 && port_given_q == '0);

  for (genvar g = 0; g < G; g++) begin : g_given_group
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      a_given_copy :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          (given_q[g][r] & ~(copy_q[g][r] & ~queued_q[g][r])) == '0);
    end
  end

  // ---------------------------------------------------------------- FREE ROWS AND COUNTS
  // A row is on its free list exactly when it has no copy, and the reference count of a row
  // in use is its copies left.
  for (genvar g = 0; g < G; g++) begin : g_counts
    logic [ ROWS-1:0] held;
    logic [REF_W-1:0] seen;

    assign held = g_free_rows[g].u_free_rows.u_free_list_sva.held_q;
    assign seen = g_refs[g].u_refs.forward_q ? g_refs[g].u_refs.forward_data_q :
        g_refs[g].u_refs.u_counts.g_flops.rdata_q;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic [REF_W-1:0] stored;

      assign stored = g_refs[g].u_refs.u_counts.g_flops.memory_q[r];

      a_held_in_use :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          held[r] == (copy_q[g][r] != '0));

      a_copies_left :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          32'(g_refs[g].u_refs.u_refs_sva.left_q[r]) == $countones(
          copy_q[g][r]
      ));

      a_stored_count :
      assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
          copy_q[g][r] == '0
          || 32'(stored) == $countones(
          copy_q[g][r]
      ));
    end

    a_seen_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i || tainted_q)
        !read_start_i[g] || 32'(seen) == $countones(
        copy_q[g][read_row_i[g]]
    ));
  end

  // ---------------------------------------------------------------- ROWS FOR PLACED WRITES
  // The writes still placed in a window never outnumber the rows a group can hand out in time.
  // A row given back reaches the free list head three cycles later, so the two latest are not
  // counted. The placement samples the free rows in phase 1 for the next window.
  for (genvar g = 0; g < G; g++) begin : g_place
    logic [1:0] freed_q;  // rows given back in the last two cycles
    int unsigned owed;
    int unsigned ready;
    int unsigned sampled;
    int unsigned granted;

    assign freed_q = g_free_rows[g].u_free_rows.u_free_list_sva.pushed_q;

    always_comb begin
      owed = 0;
      for (int k = 0; k < SLOT_CYCLES; k++) begin
        owed += 32'(u_place.write_o[k][g] && k >= 32'(phase_i));
      end
      ready   = 32'(row_count_i[g]) - 32'(freed_q[0]) - 32'(freed_q[1]);
      sampled = 32'(u_place.free_q[g]);
      granted = 32'(u_place.group_writes_q[g]);
    end

    a_rows_owed :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        32'(row_count_i[g]) >= 32'(freed_q[0]) + 32'(freed_q[1]) && owed <= ready);

    a_rows_sampled :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        phase_i == 2'd2 ? sampled + owed + 32'(freed_q[0]) <= 32'(row_count_i[g]) :
        phase_i == 2'd3 ? sampled + owed <= ready && granted <= sampled && granted <= 4 : 1'b1);

    for (genvar k = 0; k < SLOT_CYCLES; k++) begin : g_phase
      a_write_not_on_read :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(u_place.write_o[k][g] && active_busy_i[g][k]));
    end
  end

endmodule

bind rsf_output_buffer rsf_output_buffer_sva #(
    .PACKET  (PACKET),
    .G       (G),
    .N       (N),
    .CAPACITY(CAPACITY),
    .START_W ($bits(start_t)),
    .PORT_LSB(TX_W + 1),
    .ROW_LSB (TX_W + PORT_IW + LINK_W + 2)
) u_output_buffer_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .frozen_i        (frozen_q),
    .phase_i         (phase_i),
    .row_count_i     (row_count),
    .queue_count_i   (queue_count),
    .append_i        (append),
    .append_flip_i   (append_flip),
    .dequeue_i       (dequeue),
    .head_ready_i    (head_ready),
    .head_addr_i     (head_addr),
    .head_parity_ok_i(head_parity_ok),
    .write_start_i   (write_start),
    .write_row_i     (row_head),
    .write_ports_i   (write_ports),
    .read_taken_i    (read_taken),
    .release_taken_i (release_taken),
    .read_addr_i     (read_addr_i),
    .release_addr_i  (release_addr_i),
    .plan_busy_i     (plan_busy_q),
    .plan_read_i     (plan_read_q),
    .active_busy_i   (active_busy_q),
    .active_read_i   (active_read_q),
    .next_read_i     (next_read),
    .next_row_i      (next_row),
    .read_start_i    (read_start),
    .read_row_i      (freed_row),
    .start_i         (start),
    .row_free_i      (row_free)
);
