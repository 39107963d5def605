// Proof harness for the contract of the cell read plan, driven only by the contract's takes.
module rsf_output_buffer_plan_contract_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS  = 2,
    localparam int unsigned CELLS  = 8 * PORTS,
    localparam int unsigned ADDR_W = $clog2(CELLS),
    localparam int unsigned G      = PORTS,
    localparam int unsigned TX_W   = 2
) (
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input logic [      1:0]                                 phase_i,
    input logic                                             frozen_i,
    input logic [PORTS-1:0]                                 tx_room_i,
    input logic [PORTS-1:0][       TX_W-1:0]                tx_slot_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0]                head_ready_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0][ADDR_W-1:0]    head_addr_i,
    input logic [PORTS-1:0][NUM_CLASSES-1:0]                head_parity_ok_i,
    input logic [    G-1:0]                                 read_start_i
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
  localparam int unsigned PORT_IW = $clog2(PORTS);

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

  logic [PORTS-1:0][NUM_CLASSES-1:0] dequeue;
  logic [PORTS-1:0] planned;
  logic head_parity_error;
  logic [G-1:0][SLOT_CYCLES-1:0] plan_busy;
  start_t [G-1:0][SLOT_CYCLES-1:0] plan_read;
  logic [G-1:0][SLOT_CYCLES-1:0] active_busy;
  start_t [G-1:0][SLOT_CYCLES-1:0] active_read;
  logic [ADDR_W:0] reads_pending;

  rsf_output_buffer_read_plan #(
      .CFG     (CFG),
      .start_t (start_t),
      .TX_CELLS(4)
  ) u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .phase_i            (phase_i),
      .frozen_i           (frozen_i),
      .tx_room_i          (tx_room_i),
      .tx_slot_i          (tx_slot_i),
      .head_ready_i       (head_ready_i),
      .head_addr_i        (head_addr_i),
      .head_parity_ok_i   (head_parity_ok_i),
      .read_start_i       (read_start_i),
      .dequeue_o          (dequeue),
      .planned_o          (planned),
      .head_parity_error_o(head_parity_error),
      .plan_busy_o        (plan_busy),
      .plan_read_o        (plan_read),
      .active_busy_o      (active_busy),
      .active_read_o      (active_read),
      .reads_pending_o    (reads_pending)
  );

  // ---------------------------------------------------------------- READS IN THE WINDOWS
  // A read is in the plan in phases 2 and 3 and in the active window from its phase on. Each
  // such read names a pending copy, and no two name the same copy.
  localparam int unsigned SLOTS = 2 * SLOT_CYCLES;

  a_reset_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.u_plan_contract.started_q || plan_busy == '0 && active_busy == '0
      && u_dut.request_q == '0);

  logic [G-1:0][SLOTS-1:0] window_busy;
  int unsigned window_reads;

  always_comb begin
    window_reads = 0;
    for (int g = 0; g < G; g++) window_reads += $countones(window_busy[g]);
  end

  // Every pending read sits in a window, one per port and window at most.
  a_pending_in_windows :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(reads_pending) == window_reads);

  a_plan_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(plan_busy) <= PORTS);

  a_active_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(active_busy) <= PORTS);

  for (genvar g = 0; g < G; g++) begin : g_group
    logic [SLOTS-1:0] busy;
    logic [SLOTS-1:0][ADDR_W-1:0] addr;
    logic [SLOTS-1:0][PORT_IW-1:0] port;

    always_comb begin
      for (int k = 0; k < SLOT_CYCLES; k++) begin
        busy[k] = active_busy[g][k] && k >= 32'(phase_i);
        addr[k] = {1'(g), active_read[g][k].row};
        port[k] = active_read[g][k].port;
        busy[SLOT_CYCLES+k] = plan_busy[g][k] && phase_i >= 2'd2;
        addr[SLOT_CYCLES+k] = {1'(g), plan_read[g][k].row};
        port[SLOT_CYCLES+k] = plan_read[g][k].port;
      end
    end

    assign window_busy[g] = busy;

    for (genvar k = 0; k < SLOTS; k++) begin : g_slot
      a_window_pending :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !busy[k] || u_dut.u_plan_contract.pending_q[addr[k]][port[k]]);

      for (genvar j = k + 1; j < SLOTS; j++) begin : g_other
        a_window_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !(busy[k] && busy[j]) || addr[k] != addr[j] || port[k] != port[j]);
      end
    end
  end

endmodule
