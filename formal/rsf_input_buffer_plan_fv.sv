// Proof harness for the input-buffer read plan alone, driven by free fronts and free plans.
module rsf_input_buffer_plan_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 4 * NUM_CLASSES + NUM_CLASSES,
    localparam int unsigned ROW_AW  = $clog2(CELLS / PORTS),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input logic                                                clk_i,
    input logic                                                rst_ni,
    input logic                                                enable_i,
    input rsf_mask_t                                           mask_i,
    input logic                                                plan_valid_i,
    input rsf_plan_t                                           plan_i,
    input rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0]       front_i,
    input logic             [QUEUES-1:0][   FRONT_W-1:0]       front_count_i
);

  // ---------------------------------------------------------------- FRONTS
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count;

  assign front = front_i;
  assign front_count = front_count_i;

`define RSF_IB_PLAN u_dut
`define RSF_IB_WINDOW u_dut.u_plan_contract.window_q
`include "rsf_input_buffer_fv.svh"

  // ---------------------------------------------------------------- ENVIRONMENT
  // The input arbiter hands over its plan in phase 1 and names only OMs that exist, and a frozen
  // buffer stays frozen. Injection is tied off as in the bounded buffer proof, so every entry
  // in view has good parity.
  // The queues keep every front within FRONT_CELLS, with cells in range and markers only in
  // unicast queues. Their contract does not give this, so it is assumed here.
  logic enable_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) enable_q <= 1'b1;
    else enable_q <= enable_i;
  end

  always_comb begin
    assume (enable_q || !enable_i);
    assume (!plan_valid_i || phase == 2'd1);
    assume (!plan_i.bulk_valid || 32'(plan_i.bulk_om) < K);
    assume ((plan_i.direct_valid >> K) == '0);
    for (int unsigned q = 0; q < QUEUES; q++) begin
      assume (32'(front_count_i[q]) <= FRONT_CELLS);
      for (int unsigned i = 0; i < PAGE_CELLS; i++) begin
        if (32'(front_count_i[q]) > i) begin
          assume (entry_ok(front_i[q][i]) && 32'(front_i[q][i].addr) < CELLS);
          assume (q < 2 * K || !front_i[q][i].marker);
        end
      end
    end
  end

  // ---------------------------------------------------------------- UNIT
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_markers;
  logic credit_valid;
  rsf_queue_counts_t credit;
  rsf_read_start_t [PORTS-1:0][BANKS_PER_GROUP-1:0] starts;
  logic starts_slot;
  rsf_link_plan_t link_plan;
  logic parity_error;
  logic [MOD_W+1:0] mc_no_path;
  logic [MOD_W:0] om_drops;

  rsf_input_buffer_plan #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .im_index_i    (MOD_W'(0)),
      .phase_i       (phase),
      .enable_i      (enable_i),
      .mask_i        (mask_i),
      .plan_valid_i  (plan_valid_i),
      .plan_i        (plan_i),
      .front_i       (front_i),
      .front_count_i (front_count_i),
      .deq_count_o   (deq_count),
      .deq_markers_o (deq_markers),
      .credit_valid_o(credit_valid),
      .credit_o      (credit),
      .starts_o      (starts),
      .starts_slot_o (starts_slot),
      .link_plan_o   (link_plan),
      .parity_error_o(parity_error),
      .mc_no_path_o  (mc_no_path),
      .om_drops_o    (om_drops)
  );

  // ---------------------------------------------------------------- READS
  // The release starts of a plan name exactly the cells it dequeues, and those still to come
  // are the cells the contract holds as pending.
  logic [CELLS-1:0] pending;
  logic [CELLS-1:0] dequeued;
  logic addresses_good;

  assign pending  = u_dut.u_plan_contract.pending_q;
  assign dequeued = u_dut.u_plan_contract.dequeued;

  always_comb begin
    rsf_read_start_t start;
    addresses_good = 1'b1;
    for (int unsigned group = 0; group < PORTS; group++) begin
      for (int unsigned slot = 0; slot < BANKS_PER_GROUP; slot++) begin
        start = u_dut.u_accept.starts_q[group][slot];
        if (start.valid) begin
          addresses_good &= 32'(start.addr) < CELLS && 32'(start.addr) / ROWS == group;
        end
      end
    end
  end

  // DEQUEUES
  logic [COUNT_W-1:0] dequeued_count;
  logic dequeue_good;

  always_comb begin
    dequeued_count = '0;
    dequeue_good = 1'b1;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      dequeued_count += COUNT_W'(deq_count[q]) - COUNT_W'(deq_markers[q]);
      if (phase != 2'd3) dequeue_good &= deq_count[q] == '0 && deq_markers[q] == '0;
    end
  end

  // ---------------------------------------------------------------- PROPERTIES
  a_starts :
  assert property (@(posedge clk_i) disable iff (!rst_ni) starts_good && addresses_good);

  a_dequeues :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dequeue_good);

  a_dequeued_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase != 2'd3 || (dequeued == start_cells && dequeued_count == start_count));

  a_pending_reads :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending == (phase == 2'd3 ? '0 : start_cells)
      && 32'($countones(start_cells)) == 32'(start_count));

endmodule
