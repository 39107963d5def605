// Hand-off contract of the read plan: a copy taken for reading becomes a pending start of its
// row and port until that start. The cell build takes it from the queue head, the packet build
// from a read or release by address.
module rsf_output_buffer_plan_contract
  import rsf_pkg::*;
#(
    parameter  bit          PACKET     = 1'b0,
    parameter  int unsigned N          = 4,
    parameter  int unsigned CELLS      = 32,
    parameter  int unsigned START_W    = 16,
    parameter  int unsigned PORT_LSB   = 3,
    parameter  int unsigned ROW_LSB    = 8,
    localparam int unsigned G          = N,
    localparam int unsigned ROWS       = CELLS / G,
    localparam int unsigned ADDR_W     = $clog2(CELLS),
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned GROUP_IW   = $clog2(G),
    localparam int unsigned PORT_IW    = (N > 1) ? $clog2(N) : 1
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    input logic [       1:0]                                    phase_i,
    input logic [     N-1:0][NUM_CLASSES-1:0]                   head_ready_i,
    input logic [     N-1:0][NUM_CLASSES-1:0][      ADDR_W-1:0] head_addr_i,
    input logic [     N-1:0][NUM_CLASSES-1:0]                   head_parity_ok_i,
    input logic [     G-1:0]                                    read_start_i,
    input logic [     N-1:0][NUM_CLASSES-1:0]                   dequeue_i,
    input logic [     N-1:0]                                    planned_i,
    input logic                                                 head_parity_error_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0]                   plan_busy_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0][     START_W-1:0] plan_read_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0]                   active_busy_i,
    input logic [     G-1:0][SLOT_CYCLES-1:0][     START_W-1:0] active_read_i,
    input logic [ADDR_W:0]                                      reads_pending_i,
    input logic [     N-1:0]                                    read_taken_i,
    input logic [     N-1:0]                                    release_taken_i,
    input logic [ADDR_W-1:0]                                    read_addr_i     [N],
    input logic [ADDR_W-1:0]                                    release_addr_i  [N]
);

  // ---------------------------------------------------------------- COPIES TAKEN
  logic [N-1:0][NUM_CLASSES-1:0] taken;
  logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] taken_addr;
  int unsigned taken_total;

  always_comb begin
    taken_total = 0;
    for (int p = 0; p < N; p++) begin
      if (PACKET) begin
        taken[p]      = {release_taken_i[p], read_taken_i[p]};
        taken_addr[p] = {release_addr_i[p], read_addr_i[p]};
      end else begin
        taken[p]      = dequeue_i[p] & head_parity_ok_i[p];
        taken_addr[p] = head_addr_i[p];
      end
      taken_total += $countones(taken[p]);
    end
  end

  // ---------------------------------------------------------------- READ STARTS
  // A read starts in the active window at the current phase. The next one is announced a
  // cycle ahead, from the plan in phase 3.
  logic [G-1:0][ADDR_W-1:0] read_addr;
  logic [G-1:0][PORT_IW-1:0] read_port;
  logic [G-1:0] next_read;
  logic [G-1:0][ADDR_W-1:0] next_addr;
  logic [G-1:0][PORT_IW-1:0] next_port;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic [START_W-1:0] now;
      logic [START_W-1:0] next;
      now  = active_read_i[g][phase_i];
      next = (phase_i == 2'd3) ? plan_read_i[g][0] : active_read_i[g][phase_i+2'd1];
      next_read[g] = (phase_i == 2'd3) ? plan_busy_i[g][0] : active_busy_i[g][phase_i+2'd1];
      read_addr[g] = {GROUP_IW'(g), now[ROW_LSB+:ROW_ADDR_W]};
      read_port[g] = now[PORT_LSB+:PORT_IW];
      next_addr[g] = {GROUP_IW'(g), next[ROW_LSB+:ROW_ADDR_W]};
      next_port[g] = next[PORT_LSB+:PORT_IW];
    end
  end

  // ---------------------------------------------------------------- OWNERSHIP
  logic [CELLS-1:0][N-1:0] pending_q;
  logic [N-1:0][NUM_CLASSES-1:0] kept_q;
  logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] kept_addr_q;
  logic started_q;  // past the first cycle after reset
  logic stepping_q;  // phase steps by one from here on
  logic [1:0] phase_q;
  logic [G-1:0][SLOT_CYCLES-1:0] plan_busy_q;
  logic [G-1:0][SLOT_CYCLES-1:0] active_busy_q;
  logic [G-1:0] announced_q;
  logic [G-1:0][ADDR_W-1:0] announced_addr_q;
  logic [ADDR_W:0] next_pending_q;  // reads pending after the last cycle's plans and starts

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q        <= '0;
      kept_q           <= '0;
      kept_addr_q      <= '0;
      started_q        <= 1'b0;
      stepping_q       <= 1'b0;
      phase_q          <= '0;
      plan_busy_q      <= '0;
      active_busy_q    <= '0;
      announced_q      <= '0;
      announced_addr_q <= '0;
      next_pending_q   <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        if (read_start_i[g]) pending_q[read_addr[g]][read_port[g]] <= 1'b0;
      end
      for (int p = 0; p < N; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (taken[p][c]) pending_q[taken_addr[p][c]][p] <= 1'b1;
        end
      end
      kept_q           <= head_ready_i & ~dequeue_i;
      kept_addr_q      <= head_addr_i;
      started_q        <= 1'b1;
      stepping_q       <= started_q;
      phase_q          <= phase_i;
      plan_busy_q      <= plan_busy_i;
      active_busy_q    <= active_busy_i;
      announced_q      <= next_read;
      announced_addr_q <= next_addr;
      next_pending_q   <= reads_pending_i + (ADDR_W + 1)'(taken_total)
          - (ADDR_W + 1)'($countones(read_start_i));
    end
  end

  // ---------------------------------------------------------------- TAKES
  // The local phase is 0 in the first cycle after an OM restart and may jump once after it.
  a_takes_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stepping_q || phase_i == phase_q + 2'd1);

  for (genvar g = 0; g < G; g++) begin : g_group
    a_takes_read_start :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_start_i[g] == active_busy_i[g][phase_i]);
  end

  for (genvar p = 0; p < N; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_takes_fresh_copy :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !taken[p][c] || 32'(taken_addr[p][c]) < CELLS && !pending_q[taken_addr[p][c]][p]);

      if (!PACKET) begin : g_cell
        a_takes_head_kept :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !kept_q[p][c] || head_ready_i[p][c] && head_addr_i[p][c] == kept_addr_q[p][c]);
      end
    end

    if (PACKET) begin : g_packet
      a_takes_read_or_release :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(read_taken_i[p] && release_taken_i[p] && read_addr_i[p] == release_addr_i[p]));
    end
  end

  // ---------------------------------------------------------------- GIVES
  a_gives_pending_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reads_pending_i == (started_q ? next_pending_q : '0));

  // At most one read per port in the plan and one in the active window, two of each in the
  // packet build. The composed sum needs this bound, or its induction step can start from a
  // count that wraps.
  a_gives_pending_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(reads_pending_i) <= (PACKET ? 4 : 2) * N);

  if (!PACKET) begin : g_cell_gives
    a_gives_parity_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        head_parity_error_i == ((dequeue_i & ~head_parity_ok_i) != '0));

    for (genvar p = 0; p < N; p++) begin : g_port_gives
      a_gives_dequeue_ready :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          (dequeue_i[p] & ~head_ready_i[p]) == '0 && !(dequeue_i[p][0] && dequeue_i[p][1]));

      a_gives_planned :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          planned_i[p] == ((dequeue_i[p] & head_parity_ok_i[p]) != '0));
    end
  end

  for (genvar g = 0; g < G; g++) begin : g_group_gives
    a_gives_read_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !read_start_i[g] || 32'(read_port[g]) < N && pending_q[read_addr[g]][read_port[g]]);

    a_gives_announced :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        read_start_i[g] == announced_q[g] && (!read_start_i[g] || read_addr[g] == announced_addr_q[g]));

    // The read announced next is pending and is not the copy read now.
    a_gives_next_pending :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !next_read[g] || 32'(next_port[g]) < N && pending_q[next_addr[g]][next_port[g]]
        && !(read_start_i[g] && read_addr[g] == next_addr[g] && read_port[g] == next_port[g]));

    // The windows change only at their phase: the plan after phase 1, the active window from
    // the plan after phase 3.
    a_gives_windows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !stepping_q || (phase_q == 2'd1 || plan_busy_i[g] == plan_busy_q[g])
        && active_busy_i[g] == ((phase_q == 2'd3) ? plan_busy_q[g] : active_busy_q[g]));
  end

endmodule

bind rsf_output_buffer_read_plan rsf_output_buffer_plan_contract #(
    .N       (N),
    .CELLS   (CFG.ob_cells),
    .START_W ($bits(start_t)),
    .PORT_LSB(TX_W + 1),
    .ROW_LSB (TX_W + PORT_IW + rsf_pkg::LINK_W + 2)
) u_plan_contract (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .phase_i         (phase_i),
    .head_ready_i    (head_ready_i),
    .head_addr_i     (head_addr_i),
    .head_parity_ok_i(head_parity_ok_i),
    .read_start_i    (read_start_i),
    .dequeue_i       (dequeue_o),
    .planned_i       (planned_o),
    .head_parity_error_i(head_parity_error_o),
    .plan_busy_i     (plan_busy_o),
    .plan_read_i     (plan_read_o),
    .active_busy_i   (active_busy_o),
    .active_read_i   (active_read_o),
    .reads_pending_i (reads_pending_o),
    .read_taken_i    ('0),
    .release_taken_i ('0),
    .read_addr_i     ('{default: '0}),
    .release_addr_i  ('{default: '0})
);

bind rsf_output_buffer_desc_plan rsf_output_buffer_plan_contract #(
    .PACKET  (1'b1),
    .N       (N),
    .CELLS   (CFG.ob_cells),
    .START_W ($bits(start_t)),
    .PORT_LSB(TX_W + 1),
    .ROW_LSB (TX_W + PORT_IW + rsf_pkg::LINK_W + 2)
) u_plan_contract (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .phase_i            (phase_i),
    .head_ready_i       ('0),
    .head_addr_i        ('0),
    .head_parity_ok_i   ('0),
    .read_start_i       (read_start_i),
    .dequeue_i          ('0),
    .planned_i          (planned_o),
    .head_parity_error_i(1'b0),
    .plan_busy_i        (plan_busy_o),
    .plan_read_i        (plan_read_o),
    .active_busy_i      (active_busy_o),
    .active_read_i      (active_read_o),
    .reads_pending_i    (reads_pending_o),
    .read_taken_i       (read_taken_o),
    .release_taken_i    (release_taken_o),
    .read_addr_i        (read_addr_i),
    .release_addr_i     (release_addr_i)
);
