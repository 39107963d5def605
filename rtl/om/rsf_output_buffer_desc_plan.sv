// Output-buffer plan of the packet build: reads and releases by address, four starts per group.
module rsf_output_buffer_desc_plan
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    parameter  type         start_t  = logic,
    parameter  int unsigned TX_CELLS = 4,
    localparam int unsigned N        = CFG.ports_per_module,
    localparam int unsigned G        = N,
    localparam int unsigned ADDR_W   = $clog2(CFG.ob_cells),
    localparam int unsigned TX_W     = $clog2(TX_CELLS)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input logic frozen_i,
    input logic [N-1:0] tx_room_i,
    input logic [N-1:0][TX_W-1:0] tx_slot_i,
    input logic read_valid_i[N],
    output logic read_ready_o[N],
    input logic [ADDR_W-1:0] read_addr_i[N],
    input logic release_valid_i[N],
    output logic release_ready_o[N],
    input logic [ADDR_W-1:0] release_addr_i[N],
    input logic [G-1:0] read_start_i,
    output logic [N-1:0] planned_o,  // reads, each with a FIFO slot
    output logic [N-1:0] read_taken_o,
    output logic [N-1:0] release_taken_o,
    output logic [G-1:0][SLOT_CYCLES-1:0] plan_busy_o,
    output start_t [G-1:0][SLOT_CYCLES-1:0] plan_read_o,
    output logic [G-1:0][SLOT_CYCLES-1:0] active_busy_o,
    output start_t [G-1:0][SLOT_CYCLES-1:0] active_read_o,
    output logic [ADDR_W:0] reads_pending_o
);

  localparam int unsigned ROW_ADDR_W = $clog2(CFG.ob_cells / G);
  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned PORT_IW = $clog2(N);
  localparam int unsigned CELL_COUNT_W = ADDR_W + 1;
  localparam int unsigned READS_PER_GROUP = SLOT_CYCLES;
  localparam int unsigned REQUESTS = 2 * N;  // reads of ports 0..n-1, then their releases
  localparam int unsigned REQUEST_IW = $clog2(REQUESTS);

  // ---------------------------------------------------------------- REQUESTS
  // Phase 0 takes every port's read, when its transmit FIFO has room, and its release. Phase 1
  // gives every group at most four starts, in request order from a rotating start. The
  // requester holds its address until the start is granted.
  logic [REQUESTS-1:0] live;
  logic [REQUESTS-1:0][ADDR_W-1:0] live_addr;
  logic [REQUESTS-1:0] next_request;
  logic [REQUESTS-1:0][ADDR_W-1:0] request_addr_q;
  logic [REQUEST_IW-1:0] rotate_q;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      live[p] = read_valid_i[p];
      live[N+p] = release_valid_i[p];
      live_addr[p] = read_addr_i[p];
      live_addr[N+p] = release_addr_i[p];
    end
    for (int r = 0; r < REQUESTS; r++) begin
      next_request[r] = live[r] && !frozen_i && (r >= N || tx_room_i[r%N]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_addr_q <= '0;
    end else if (phase_i == 2'd0) begin
      request_addr_q <= live_addr;
    end
  end

  // ---------------------------------------------------------------- GROUP LIMIT
  // The phase 1 grant is picked in phase 0 from the requests being latched and registered, so
  // the ready outputs leave a flop. The pick still matches a pick made in phase 1 because
  // rotate_q only moves at the end of phase 1 and a waiting requester keeps valid and address.
  // This needs phase_i to step by one, which the slot timer phase does and the local phase of
  // the cell build does not after an OM restart.
  logic [REQUESTS-1:0][GROUP_IW-1:0] next_group;
  logic [REQUESTS-1:0] pick;
  logic [REQUESTS-1:0][1:0] pick_phase;
  logic [REQUESTS-1:0] grant_q;  // high in phase 1 only
  logic [REQUESTS-1:0][1:0] start_phase_q;
  logic [REQUESTS-1:0][GROUP_IW-1:0] request_group;

  always_comb begin
    for (int r = 0; r < REQUESTS; r++) begin
      next_group[r] = live_addr[r][ADDR_W-1-:GROUP_IW];
      request_group[r] = request_addr_q[r][ADDR_W-1-:GROUP_IW];
    end
    for (int r = 0; r < REQUESTS; r++) begin
      int unsigned ahead;
      logic [REQUEST_IW-1:0] my_turn;
      ahead   = 0;
      my_turn = REQUEST_IW'(r) - rotate_q;
      for (int o = 0; o < REQUESTS; o++) begin
        if (next_request[o] && next_group[o] == next_group[r]
            && REQUEST_IW'(o) - rotate_q < my_turn) begin
          ahead++;
        end
      end
      pick[r]       = next_request[r] && ahead < READS_PER_GROUP;
      pick_phase[r] = 2'(ahead);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q       <= '0;
      start_phase_q <= '0;
    end else begin
      grant_q <= (phase_i == 2'd0) ? pick : '0;
      if (phase_i == 2'd0) begin
        start_phase_q <= pick_phase;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < N; p++) begin
      read_ready_o[p]    = grant_q[p];
      release_ready_o[p] = grant_q[N+p];
      read_taken_o[p]    = grant_q[p];
      release_taken_o[p] = grant_q[N+p];
    end
  end

  assign planned_o = grant_q[N-1:0];

  // ---------------------------------------------------------------- PLAN WINDOWS
  // A release takes a group start like a read, so its reference count is handled in the start
  // cycle, but its start record is not valid and the banks stay idle.
  logic [G-1:0][SLOT_CYCLES-1:0] plan_busy_q;
  start_t [G-1:0][SLOT_CYCLES-1:0] plan_read_q;
  logic [G-1:0][SLOT_CYCLES-1:0] active_busy_q;
  start_t [G-1:0][SLOT_CYCLES-1:0] active_read_q;
  logic [CELL_COUNT_W-1:0] reads_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_busy_q     <= '0;
      plan_read_q     <= '0;
      active_busy_q   <= '0;
      active_read_q   <= '0;
      rotate_q        <= '0;
      reads_pending_q <= '0;
    end else begin
      if (phase_i == 2'd1) begin
        plan_busy_q <= '0;
        plan_read_q <= '0;
        for (int r = 0; r < REQUESTS; r++) begin
          if (grant_q[r]) begin
            plan_busy_q[request_group[r]][start_phase_q[r]] <= 1'b1;
            plan_read_q[request_group[r]][start_phase_q[r]] <= '{
                valid: r < N,
                write: 1'b0,
                row: request_addr_q[r][ROW_ADDR_W-1:0],
                link: '0,
                buffer: 1'b0,
                port: PORT_IW'(r % N),
                slot: (r < N) ? tx_slot_i[r%N] : '0,
                cls: 1'b0
            };
          end
        end
        rotate_q <= rotate_q + 1'b1;
      end
      if (phase_i == 2'd3) begin
        active_busy_q <= plan_busy_q;
        active_read_q <= plan_read_q;
      end
      reads_pending_q <= reads_pending_q + CELL_COUNT_W'($countones(
          grant_q
      )) - CELL_COUNT_W'($countones(
          read_start_i
      ));
    end
  end

  assign plan_busy_o = plan_busy_q;
  assign plan_read_o = plan_read_q;
  assign active_busy_o = active_busy_q;
  assign active_read_o = active_read_q;
  assign reads_pending_o = reads_pending_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_grant_in_phase1 :
  assert property (grant_q != '0 |-> phase_i == 2'd1);

  // Reference pick in phase 1
  logic [REQUESTS-1:0] request_q;
  logic [REQUESTS-1:0] competing;
  logic [REQUESTS-1:0] accept;
  logic [REQUESTS-1:0][1:0] start_phase;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q <= '0;
    end else if (phase_i == 2'd0) begin
      request_q <= next_request;
    end
  end

  always_comb begin
    for (int r = 0; r < REQUESTS; r++) begin
      competing[r] = request_q[r] && live[r];
    end
    for (int r = 0; r < REQUESTS; r++) begin
      int unsigned ahead;
      logic [REQUEST_IW-1:0] my_turn;
      ahead   = 0;
      my_turn = REQUEST_IW'(r) - rotate_q;
      for (int o = 0; o < REQUESTS; o++) begin
        if (competing[o] && request_group[o] == request_group[r]
            && REQUEST_IW'(o) - rotate_q < my_turn) begin
          ahead++;
        end
      end
      accept[r]      = phase_i == 2'd1 && competing[r] && ahead < READS_PER_GROUP;
      start_phase[r] = 2'(ahead);
    end
  end

  a_grant_ahead :
  assert property (grant_q == accept);

  for (genvar r = 0; r < REQUESTS; r++) begin : g_request_checks
    a_start_phase_ahead :
    assert property (accept[r] |-> start_phase_q[r] == start_phase[r]);
  end

  // A requester keeps its request and address until the start is granted.
  for (genvar p = 0; p < N; p++) begin : g_port_checks
    logic read_waiting_q;
    logic release_waiting_q;
    logic [ADDR_W-1:0] read_addr_q;
    logic [ADDR_W-1:0] release_addr_q;

    always_ff @(posedge clk_i) begin
      read_waiting_q    <= rst_ni && read_valid_i[p] && !read_ready_o[p];
      release_waiting_q <= rst_ni && release_valid_i[p] && !release_ready_o[p];
      read_addr_q       <= read_addr_i[p];
      release_addr_q    <= release_addr_i[p];
    end

    a_read_held :
    assert property (read_waiting_q |-> read_valid_i[p] && read_addr_i[p] == read_addr_q);
    a_release_held :
    assert property (release_waiting_q |-> release_valid_i[p]
        && release_addr_i[p] == release_addr_q);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
