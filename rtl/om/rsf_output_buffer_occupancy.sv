// Output-buffer occupancy: rows per class, copies per port, free rows and the xoff decision.
module rsf_output_buffer_occupancy
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG          = RSF_CFG_FULL,
    parameter  int unsigned TX_CELLS     = 4,
    localparam int unsigned N            = CFG.ports_per_module,
    localparam int unsigned G            = N,
    localparam int unsigned L            = CFG.modules + CFG.cms,
    localparam int unsigned ADDR_W       = $clog2(CFG.ob_cells),
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1,
    localparam int unsigned FREE_W       = $clog2(CFG.ob_cells / G + 1),
    localparam int unsigned REF_W        = $clog2(MAX_PORTS_PER_MODULE + 1),
    localparam int unsigned TX_W         = $clog2(TX_CELLS)
) (
    input  logic                                                            clk_i,
    input  logic                                                            rst_ni,
    // Only the xoff thresholds are read.
    // verilator lint_off UNUSEDSIGNAL
    input  rsf_ctrl_t                                                       ctrl_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      [           G-1:0]                                    write_start_i,
    input  logic      [           G-1:0]                                    write_cls_i,
    input  logic      [           G-1:0][      REF_W-1:0]                   write_copies_i,
    input  logic      [           G-1:0]                                    read_start_i,
    input  logic      [           G-1:0]                                    read_last_i,
    input  logic      [           G-1:0]                                    read_cls_i,
    input  logic      [           N-1:0][NUM_CLASSES-1:0][CELL_COUNT_W-1:0] queue_count_i,
    input  logic      [           G-1:0][     FREE_W-1:0]                   row_count_i,
    output logic      [CELL_COUNT_W+2:0]                                    extra_copies_o,
    output logic      [CELL_COUNT_W-1:0]                                    free_rows_o,
    output logic      [CELL_COUNT_W+2:0]                                    queued_cells_o,
    output logic                                                            guard_o,
    input  logic      [           N-1:0][         TX_W:0]                   tx_cells_i,
    input  logic      [CELL_COUNT_W-1:0]                                    reads_pending_i,
    input  logic                                                            frozen_i,
    input  logic                                                            links_idle_i,
    output logic      [ NUM_CLASSES-1:0]                                    xoff_o,
    output logic      [CELL_COUNT_W-1:0]                                    transmit_cells_o,
    output logic      [CELL_COUNT_W+3:0]                                    rows_accounted_o,
    output logic      [  CELL_COUNT_W:0]                                    rows_in_use_o,
    output logic                                                            drained_o
);

  localparam int unsigned THRESHOLD_W = CELL_ADDR_W + 1;

  // Up to nine slots of arrivals can still be linked after xoff rises, since the decisions that
  // miss it reach five slots ahead and a cell is counted two slots after its link slot. The
  // reserve holds one slot of arrivals and four rows per group for each of those slots.
  localparam int unsigned HEADROOM_SLOTS = 9;
  localparam int unsigned HEADROOM_CELLS = HEADROOM_SLOTS * L;
  localparam int unsigned GROUP_RESERVE = HEADROOM_SLOTS * BANKS_PER_GROUP;

  // ---------------------------------------------------------------- ROWS AND COPIES
  // Rows in use per class, and the copies beyond the first of every row in use. The changes of a
  // cycle are counted as population counts and one small sum, not as a chain of additions.
  localparam int unsigned COPY_SUM_W = $clog2(G * MAX_PORTS_PER_MODULE + 1);

  logic [NUM_CLASSES-1:0][CELL_COUNT_W-1:0] class_rows_q;
  logic [CELL_COUNT_W+2:0] extra_copies_q;
  logic [NUM_CLASSES-1:0][G-1:0] class_written;
  logic [NUM_CLASSES-1:0][G-1:0] class_freed;
  logic [G-1:0] read_shared;
  logic [COPY_SUM_W-1:0] copies_written;

  always_comb begin
    copies_written = '0;
    for (int g = 0; g < G; g++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_written[c][g] = write_start_i[g] && write_cls_i[g] == 1'(c);
        class_freed[c][g]   = read_last_i[g] && read_cls_i[g] == 1'(c);
      end
      read_shared[g] = read_start_i[g] && !read_last_i[g];
      if (write_start_i[g]) copies_written += COPY_SUM_W'(write_copies_i[g]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      class_rows_q   <= '0;
      extra_copies_q <= '0;
    end else begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        class_rows_q[c] <= class_rows_q[c] + CELL_COUNT_W'($countones(class_written[c])) -
            CELL_COUNT_W'($countones(class_freed[c]));
      end
      extra_copies_q <= extra_copies_q + (CELL_COUNT_W + 3)'(copies_written)
          - (CELL_COUNT_W + 3)'($countones(
          write_start_i
      )) - (CELL_COUNT_W + 3)'($countones(
          read_shared
      ));
    end
  end

  assign extra_copies_o = extra_copies_q;

  // ---------------------------------------------------------------- OCCUPANCY AND XOFF
  logic [CELL_COUNT_W+2:0] queued_cells;  // copies, up to n per row
  logic [CELL_COUNT_W-1:0] free_rows;
  logic [CELL_COUNT_W-1:0] free_rows_q;
  logic rows_low;
  logic [G-1:0] group_low;
  logic [N-1:0] port_over;
  logic guard;
  logic [NUM_CLASSES-1:0] xoff_q;
  logic guard_q;

  // A class counts rows, so a multicast cell counts once. A port counts its own copies.
  always_comb begin
    port_over    = '0;
    queued_cells = '0;
    for (int p = 0; p < N; p++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queued_cells += (CELL_COUNT_W + 3)'(queue_count_i[p][c]);
      end
      port_over[p] = THRESHOLD_W'(queue_count_i[p][0]) + THRESHOLD_W'(queue_count_i[p][1])
          >= ctrl_i.ob_port_xoff_on;
    end
    free_rows = '0;
    for (int g = 0; g < G; g++) begin
      free_rows += CELL_COUNT_W'(row_count_i[g]);
      group_low[g] = 32'(row_count_i[g]) <= GROUP_RESERVE;
    end
  end

  // The reserve compares the free rows of the previous cycle, to keep the sum out of the xoff
  // path. A cycle takes at most one row per group, so the threshold is raised by G and the
  // reserve is still reached no later than on the current sum.
  assign rows_low = 32'(free_rows_q) <= HEADROOM_CELLS + G;
  assign guard = rows_low || group_low != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_rows_q <= CELL_COUNT_W'(CFG.ob_cells);
      xoff_q      <= '0;
      guard_q     <= 1'b0;
    end else begin
      free_rows_q <= free_rows;
      guard_q     <= guard;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        if (THRESHOLD_W'(class_rows_q[c]) >= ctrl_i.ob_xoff_on || port_over != '0 || guard) begin
          xoff_q[c] <= 1'b1;
        end else if (THRESHOLD_W'(class_rows_q[c]) <= ctrl_i.ob_xoff_off) begin
          xoff_q[c] <= 1'b0;
        end
      end
    end
  end

  assign free_rows_o = free_rows;
  assign queued_cells_o = queued_cells;
  assign guard_o = guard_q;
  assign xoff_o = xoff_q;

  // ---------------------------------------------------------------- ACCOUNTING
  logic [CELL_COUNT_W-1:0] transmit_cells;
  logic drained_q;

  always_comb begin
    transmit_cells = '0;
    for (int p = 0; p < N; p++) transmit_cells += CELL_COUNT_W'(tx_cells_i[p]);
  end

  // Copies queued or on their way to a read, less the extra copies of shared rows, are the rows
  // in use. The sum is registered, so the free-row counts reach no output in the same cycle.
  logic [CELL_COUNT_W+3:0] rows_accounted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_accounted_q <= (CELL_COUNT_W + 4)'(CFG.ob_cells);
    end else begin
      rows_accounted_q <= (CELL_COUNT_W + 4)'(free_rows) + (CELL_COUNT_W + 4)'(queued_cells)
          + (CELL_COUNT_W + 4)'(reads_pending_i) - (CELL_COUNT_W + 4)'(extra_copies_q);
    end
  end

  assign rows_accounted_o = rows_accounted_q;
  assign rows_in_use_o = (CELL_COUNT_W + 1)'(class_rows_q[0])
      + (CELL_COUNT_W + 1)'(class_rows_q[1]);
  assign transmit_cells_o = transmit_cells;

  // Drained: nothing arrives, is stored, read or waits for its port. A frozen buffer never moves
  // again, so it counts as drained too.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q <= 1'b0;
    end else begin
      drained_q <= frozen_i || (links_idle_i && 32'(free_rows) == CFG.ob_cells
          && reads_pending_i == '0 && transmit_cells == '0);
    end
  end

  assign drained_o = drained_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_xoff_with_guard :
  assert property (@(posedge clk_i) disable iff (!rst_ni) guard_q |-> xoff_q == '1);
  a_reserve_not_late :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(free_rows) <= HEADROOM_CELLS |-> rows_low);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
