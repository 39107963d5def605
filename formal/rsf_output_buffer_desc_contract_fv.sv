// Proof harness for the descriptor block and the packet read plan against their contracts.
module rsf_output_buffer_desc_contract_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS  = 2,
    localparam int unsigned CELLS  = 8 * PORTS,
    localparam int unsigned ADDR_W = $clog2(CELLS),
    localparam int unsigned G      = PORTS,
    localparam int unsigned TX_W   = 2
) (
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic [      1:0]                              phase_i,
    input logic                                          frozen_i,
    input logic [PORTS-1:0]                              tx_room_i,
    input logic [PORTS-1:0][       TX_W-1:0]             tx_slot_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0]             head_ready_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0]             head_parity_ok_i,
    input logic                                          desc_ready_i   [PORTS],
    input logic                                          read_valid_i   [PORTS],
    input logic [ADDR_W-1:0]                             read_addr_i    [PORTS],
    input logic                                          release_valid_i[PORTS],
    input logic [ADDR_W-1:0]                             release_addr_i [PORTS]
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 0,
      ib_cells: 64,
      ob_cells: CELLS
  };
  localparam int unsigned ROWS = CELLS / G;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned PORT_IW = $clog2(PORTS);
  localparam int unsigned CELL_COUNT_W = ADDR_W + 1;

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [ROW_ADDR_W-1:0] row;
    logic [LINK_W-1:0]     link;
    logic                  buffer;
    logic [PORT_IW-1:0]    port;
    logic [TX_W-1:0]       slot;
    logic                  cls;
  } start_t;

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // ---------------------------------------------------------------- PACKET READ PLAN
  logic read_ready[PORTS];
  logic release_ready[PORTS];
  logic [G-1:0] read_start;
  logic [PORTS-1:0] planned;
  logic [PORTS-1:0] read_taken;
  logic [PORTS-1:0] release_taken;
  logic [G-1:0][SLOT_CYCLES-1:0] plan_busy;
  start_t [G-1:0][SLOT_CYCLES-1:0] plan_read;
  logic [G-1:0][SLOT_CYCLES-1:0] active_busy;
  start_t [G-1:0][SLOT_CYCLES-1:0] active_read;
  logic [ADDR_W:0] reads_pending;

  rsf_output_buffer_desc_plan #(
      .CFG     (CFG),
      .start_t (start_t),
      .TX_CELLS(4)
  ) u_plan (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .phase_i        (phase_i),
      .frozen_i       (frozen_i),
      .tx_room_i      (tx_room_i),
      .tx_slot_i      (tx_slot_i),
      .read_valid_i   (read_valid_i),
      .read_ready_o   (read_ready),
      .read_addr_i    (read_addr_i),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready),
      .release_addr_i (release_addr_i),
      .read_start_i   (read_start),
      .planned_o      (planned),
      .read_taken_o   (read_taken),
      .release_taken_o(release_taken),
      .plan_busy_o    (plan_busy),
      .plan_read_o    (plan_read),
      .active_busy_o  (active_busy),
      .active_read_o  (active_read),
      .reads_pending_o(reads_pending)
  );

  always_comb begin
    for (int g = 0; g < G; g++) read_start[g] = active_busy[g][phase_i];
  end

  // ---------------------------------------------------------------- DESCRIPTORS
  logic [PORTS-1:0][NUM_CLASSES-1:0] dequeue;
  logic head_parity_error;
  logic desc_valid[PORTS];
  rsf_pkt_desc_t desc[PORTS];
  logic [G-1:0] start_cls;
  logic [CELL_COUNT_W+2:0] held;

  rsf_output_buffer_desc #(
      .CFG(CFG)
  ) u_desc (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_i),
      .frozen_i           (frozen_i),
      .write_start_i      ('0),
      .write_row_i        ('0),
      .write_word_i       ('0),
      .write_flip_i       ('0),
      .write_cls_i        ('0),
      .head_ready_i       (head_ready_i),
      .head_addr_i        (head_addr_i),
      .head_parity_ok_i   (head_parity_ok_i),
      .dequeue_o          (dequeue),
      .head_parity_error_o(head_parity_error),
      .desc_valid_o       (desc_valid),
      .desc_ready_i       (desc_ready_i),
      .desc_o             (desc),
      .next_read_i        ('0),
      .next_row_i         ('0),
      .start_cls_o        (start_cls),
      .read_taken_i       (read_taken),
      .release_taken_i    (release_taken),
      .read_addr_i        (read_addr_i),
      .release_addr_i     (release_addr_i),
      .held_o             (held)
  );

  // ---------------------------------------------------------------- REASSEMBLY
  // Reassembly reads or releases only a copy it was given and still holds, never both at once,
  // and holds valid and address until the grant.
  logic [CELLS-1:0][PORTS-1:0] given;

  assign given = u_desc.u_desc_contract.given_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_requester
    logic read_waiting_q;
    logic release_waiting_q;
    logic [ADDR_W-1:0] read_addr_q;
    logic [ADDR_W-1:0] release_addr_q;

    always_ff @(posedge clk_i) begin
      read_waiting_q    <= rst_ni && read_valid_i[p] && !read_ready[p];
      release_waiting_q <= rst_ni && release_valid_i[p] && !release_ready[p];
      read_addr_q       <= read_addr_i[p];
      release_addr_q    <= release_addr_i[p];
    end

    always_comb begin
      if (rst_ni) begin
        assume (!read_valid_i[p] || given[read_addr_i[p]][p]);
        assume (!release_valid_i[p] || given[release_addr_i[p]][p]);
        assume (!(read_valid_i[p] && release_valid_i[p] && read_addr_i[p] == release_addr_i[p]));
        assume (!read_waiting_q || read_valid_i[p] && read_addr_i[p] == read_addr_q);
        assume (!release_waiting_q || release_valid_i[p] && release_addr_i[p] == release_addr_q);
      end
    end
  end

  // ---------------------------------------------------------------- START
  // Both contracts take the phase, which the two blocks share here.
  logic stepping;
  logic [1:0] last_phase;

  assign stepping   = u_plan.u_plan_contract.stepping_q;
  assign last_phase = u_plan.u_plan_contract.phase_q;

  a_contract_start :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (!stepping || u_plan.u_plan_contract.started_q)
      && u_desc.u_desc_contract.started_q == u_plan.u_plan_contract.started_q
      && u_desc.u_desc_contract.stepping_q == stepping);

  a_reset_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_plan.u_plan_contract.started_q || plan_busy == '0 && active_busy == '0
      && u_plan.grant_q == '0 && u_desc.dequeue_q == '0);

  // No head is ready in the first cycle, so nothing is requested or given before the phase
  // steps.
  a_no_early_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stepping || u_desc.request_q == '0 && u_desc.dequeue_q == '0 && given == '0);

  a_grant_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_plan.grant_q == '0 || stepping && last_phase == 2'd0);

  // ---------------------------------------------------------------- PLAN WINDOWS
  // A read or release granted in phase 1 is in the plan in phases 2 and 3 and in the active
  // window from its phase on. Each names a pending copy, and no two name the same copy.
  localparam int unsigned SLOTS = 2 * SLOT_CYCLES;

  // Grants of one group take distinct phases.
  for (genvar r = 0; r < 2 * PORTS; r++) begin : g_grant
    for (genvar o = r + 1; o < 2 * PORTS; o++) begin : g_other
      a_grant_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(u_plan.grant_q[r] && u_plan.grant_q[o])
          || u_plan.request_group[r] != u_plan.request_group[o]
          || u_plan.start_phase_q[r] != u_plan.start_phase_q[o]);
    end
  end

  logic [G-1:0][SLOTS-1:0] window_busy;
  logic [G-1:0][SLOTS-1:0][ADDR_W-1:0] window_addr;
  logic [G-1:0][SLOTS-1:0][PORT_IW-1:0] window_port;
  int unsigned window_reads;

  always_comb begin
    window_reads = 0;
    for (int g = 0; g < G; g++) window_reads += $countones(window_busy[g]);
  end

  a_pending_in_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_pending) == window_reads);

  a_plan_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(plan_busy) <= 2 * PORTS);

  a_active_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(active_busy) <= 2 * PORTS);

  for (genvar g = 0; g < G; g++) begin : g_group
    logic [SLOTS-1:0] busy;
    logic [SLOTS-1:0][ADDR_W-1:0] addr;
    logic [SLOTS-1:0][PORT_IW-1:0] port;

    always_comb begin
      for (int k = 0; k < SLOT_CYCLES; k++) begin
        busy[k] = active_busy[g][k] && k >= 32'(phase_i);
        addr[k] = {GROUP_IW'(g), active_read[g][k].row};
        port[k] = active_read[g][k].port;
        busy[SLOT_CYCLES+k] = plan_busy[g][k] && phase_i >= 2'd2;
        addr[SLOT_CYCLES+k] = {GROUP_IW'(g), plan_read[g][k].row};
        port[SLOT_CYCLES+k] = plan_read[g][k].port;
      end
    end

    assign window_busy[g] = busy;
    assign window_addr[g] = addr;
    assign window_port[g] = port;

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_window_pending :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !busy[k] || u_plan.u_plan_contract.pending_q[addr[k]][port[k]]);

      for (genvar j = k + 1; j < SLOTS; j++) begin : g_other
        a_window_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(busy[k] && busy[j]) || addr[k] != addr[j] || port[k] != port[j]);
      end
    end
  end

  // ---------------------------------------------------------------- PENDING AND GIVEN
  // Every pending copy is listed in a window. A copy can be given again while its start is
  // pending, because it is dequeued in phase 1 and its start may come in phase 2 or 3. Such a
  // copy must be in the active window at or after the phase, so its next grant finds it started.
  logic [CELLS-1:0][PORTS-1:0] listed;
  logic [CELLS-1:0][PORTS-1:0] starts_late;
  logic [CELLS-1:0][PORTS-1:0] pending;

  assign pending = u_plan.u_plan_contract.pending_q;

  always_comb begin
    listed      = '0;
    starts_late = '0;
    for (int g = 0; g < G; g++) begin
      for (int k = 0; k < SLOTS; k++) begin
        if (window_busy[g][k]) begin
          listed[window_addr[g][k]][window_port[g][k]] = 1'b1;
          if (k < SLOT_CYCLES && phase_i >= 2'd2) begin
            starts_late[window_addr[g][k]][window_port[g][k]] = 1'b1;
          end
        end
      end
    end
  end

  a_pending_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (pending & ~listed) == '0);

  a_given_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (given & pending & ~starts_late) == '0);

  // ---------------------------------------------------------------- GRANTS AND DEQUEUES
  localparam int unsigned PARTS = CELLS / 4;
  localparam int unsigned PART_W = 3;

  // A grant of phase 1 was requested in phase 0 with the address it latched. A dequeue of
  // phase 1 names the head kept from phase 0 with the verdict registered then.
  for (genvar p = 0; p < PORTS; p++) begin : g_port
    a_read_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_plan.grant_q[p] || g_requester[p].read_waiting_q
        && g_requester[p].read_addr_q == u_plan.request_addr_q[p]);

    a_release_grant :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !u_plan.grant_q[PORTS+p] || g_requester[p].release_waiting_q
        && g_requester[p].release_addr_q == u_plan.request_addr_q[PORTS+p]);

    logic [NUM_CLASSES-1:0] request_cls;

    assign request_cls = NUM_CLASSES'(1) << u_desc.request_cls_q[p];

    a_request_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(stepping && last_phase == 2'd0 && u_desc.request_q[p])
        || u_desc.u_desc_contract.kept_q[p][u_desc.request_cls_q[p]]
        && u_desc.u_desc_contract.kept_addr_q[p][u_desc.request_cls_q[p]]
        == u_desc.request_addr_q[p]
        && u_desc.u_desc_contract.kept_parity_q[p][u_desc.request_cls_q[p]]
        == u_desc.parity_ok_q[p]);

    a_dequeue_requested :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_desc.dequeue_q[p] == '0 || stepping && last_phase == 2'd0 && u_desc.request_q[p]
        && u_desc.dequeue_q[p] == request_cls);

    // The copies a port holds, counted by the block and by the contract. The given copies are
    // also counted in parts of four addresses, because the solver cannot relate a count over
    // every address to the same count after an update at an arbitrary address.
    logic [PARTS-1:0][PART_W-1:0] part_copies_q;
    logic [PARTS-1:0][PART_W-1:0] part_given;
    logic [CELL_COUNT_W-1:0] part_sum;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        part_copies_q <= '0;
      end else begin
        logic [PARTS-1:0][PART_W-1:0] next;
        next = part_copies_q;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (dequeue[p][c] && head_parity_ok_i[p][c]) begin
            next[head_addr_i[p][c][ADDR_W-1:2]] += PART_W'(1);
          end
        end
        if (read_taken[p]) next[read_addr_i[p][ADDR_W-1:2]] -= PART_W'(1);
        if (release_taken[p]) next[release_addr_i[p][ADDR_W-1:2]] -= PART_W'(1);
        part_copies_q <= next;
      end
    end

    always_comb begin
      part_sum = '0;
      for (int q = 0; q < PARTS; q++) begin
        part_given[q] = '0;
        for (int a = 0; a < 4; a++) part_given[q] += PART_W'(given[4*q+a][p]);
        part_sum += CELL_COUNT_W'(part_copies_q[q]);
      end
    end

    a_part_given :
    assert property (@(posedge clk_i) disable iff (!rst_ni) part_copies_q == part_given);

    a_held_parts :
    assert property (@(posedge clk_i) disable iff (!rst_ni) u_desc.held_q[p] == part_sum);
  end

  a_parity_error_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_desc.parity_error_q == ((u_desc.accept & ~u_desc.parity_ok_q) != '0));

  // ---------------------------------------------------------------- HELD COUNT
  logic [CELL_COUNT_W+2:0] held_now;

  always_comb begin
    held_now = '0;
    for (int p = 0; p < PORTS; p++) held_now += (CELL_COUNT_W + 3)'(u_desc.held_q[p]);
  end

  a_held_step :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_now == held + u_desc.u_desc_contract.handed_q - u_desc.u_desc_contract.taken_q);

endmodule
