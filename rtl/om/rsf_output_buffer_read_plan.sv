// Output-buffer read plan: one head per port a slot, at most four reads per group.
module rsf_output_buffer_read_plan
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
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic   [     1:0]                              phase_i,
    input  logic                                           frozen_i,
    input  logic   [   N-1:0]                              tx_room_i,
    input  logic   [   N-1:0][       TX_W-1:0]             tx_slot_i,
    input  logic   [   N-1:0][NUM_CLASSES-1:0]             head_ready_i,
    input  logic   [   N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr_i,
    input  logic   [   N-1:0][NUM_CLASSES-1:0]             head_parity_ok_i,
    input  logic   [   G-1:0]                              read_start_i,
    output logic   [   N-1:0][NUM_CLASSES-1:0]             dequeue_o,
    output logic   [   N-1:0]                              planned_o,
    output logic                                           head_parity_error_o,
    output logic   [   G-1:0][SLOT_CYCLES-1:0]             plan_busy_o,
    output start_t [   G-1:0][SLOT_CYCLES-1:0]             plan_read_o,
    output logic   [   G-1:0][SLOT_CYCLES-1:0]             active_busy_o,
    output start_t [   G-1:0][SLOT_CYCLES-1:0]             active_read_o,
    output logic   [ADDR_W:0]                              reads_pending_o
);

  localparam int unsigned ROW_ADDR_W = $clog2(CFG.ob_cells / G);
  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned PORT_IW = $clog2(N);
  localparam int unsigned CELL_COUNT_W = ADDR_W + 1;
  localparam int unsigned READS_PER_GROUP = SLOT_CYCLES;

  // ---------------------------------------------------------------- REQUESTS
  // Phase 0 picks each port's head, class 0 first, when its transmit FIFO has room. Phase 1
  // gives every group at most four reads, in port order from a rotating start, and dequeues.
  logic [N-1:0] request_q;
  logic [N-1:0] request_cls_q;
  logic [N-1:0][ADDR_W-1:0] request_addr_q;
  logic [PORT_IW-1:0] rotate_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q      <= '0;
      request_cls_q  <= '0;
      request_addr_q <= '0;
    end else if (phase_i == 2'd0) begin
      for (int p = 0; p < N; p++) begin
        request_q[p] <= tx_room_i[p] && !frozen_i && (head_ready_i[p][0] || head_ready_i[p][1]);
        request_cls_q[p] <= !head_ready_i[p][0];
        request_addr_q[p] <= head_ready_i[p][0] ? head_addr_i[p][0] : head_addr_i[p][1];
      end
    end
  end

  always_comb begin
    head_parity_error_o = 1'b0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (dequeue_o[p][c] && !head_parity_ok_i[p][c]) head_parity_error_o = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- GROUP LIMIT
  logic [N-1:0] accept;
  logic [N-1:0][1:0] read_phase;
  logic [N-1:0][GROUP_IW-1:0] request_group;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      request_group[p] = request_addr_q[p][ADDR_W-1-:GROUP_IW];
    end
    for (int p = 0; p < N; p++) begin
      int unsigned ahead;
      logic [PORT_IW-1:0] my_turn;
      ahead   = 0;
      my_turn = PORT_IW'(p) - rotate_q;
      for (int o = 0; o < N; o++) begin
        if (request_q[o] && request_group[o] == request_group[p]
            && PORT_IW'(o) - rotate_q < my_turn) begin
          ahead++;
        end
      end
      accept[p]     = phase_i == 2'd1 && request_q[p] && ahead < READS_PER_GROUP;
      read_phase[p] = 2'(ahead);
    end
    for (int p = 0; p < N; p++) begin
      dequeue_o[p][0] = accept[p] && !request_cls_q[p];
      dequeue_o[p][1] = accept[p] && request_cls_q[p];
    end
  end

  // A head whose address fails parity is dequeued but not read, and the buffer freezes.
  always_comb begin
    for (int p = 0; p < N; p++) begin
      planned_o[p] = accept[p] && head_parity_ok_i[p][request_cls_q[p]];
    end
  end

  // ---------------------------------------------------------------- PLAN WINDOWS
  // Plan for the next window, then the one in use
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
        for (int p = 0; p < N; p++) begin
          if (planned_o[p]) begin
            plan_busy_q[request_group[p]][read_phase[p]] <= 1'b1;
            plan_read_q[request_group[p]][read_phase[p]] <= '{
                valid: 1'b1,
                write: 1'b0,
                row: request_addr_q[p][ROW_ADDR_W-1:0],
                link: '0,
                buffer: 1'b0,
                port: PORT_IW'(p),
                slot: tx_slot_i[p],
                cls: request_cls_q[p]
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
          planned_o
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
  default disable iff (!rst_ni); a_accept_in_phase1 :
  assert property (accept != '0 |-> phase_i == 2'd1);
  a_planned_has_room :
  assert property (planned_o != '0 |-> (planned_o & ~request_q) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
