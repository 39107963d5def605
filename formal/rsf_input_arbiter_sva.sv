// Input arbiter checks shared by the formal proofs and the arbiter testbench.
module rsf_input_arbiter_sva
  import rsf_pkg::*;
#(
    parameter  int unsigned K      = 4,
    parameter  int unsigned PV_W   = 12,
    localparam int unsigned PTR_W  = $clog2(K),
    localparam int unsigned TAKE_W = COUNT_W,
    localparam int unsigned RES_W  = 1 + MOD_W + NUM_CLASSES * TAKE_W,
    localparam int unsigned FILL_W = 3 * MAX_MODULES
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic              [              1:0] phase_i,
    input logic              [IM_QUEUES-1:0][PV_W-1:0] pv_i,
    input logic              [    LANES-1:0][RES_W-1:0] reservation_i,
    input logic              [   FILL_W-1:0]     fill_s4_i,
    input logic              [   FILL_W-1:0]     fill_s3_i,
    input logic              [   FILL_W-1:0]     fill_s2_i,
    input logic              [    RES_W-1:0]     bulk_s4_i,
    input logic              [    RES_W-1:0]     bulk_s3_i,
    input logic                                  plan_valid_o,
    // verilator lint_off UNUSEDSIGNAL
    // The multicast plan fields stay zero until multicast copies are sent.
    input rsf_plan_t                             plan_o,
    // verilator lint_on UNUSEDSIGNAL
    input rsf_queue_counts_t                     enq_counts_i,
    input logic                                  credit_valid_i,
    input rsf_queue_counts_t                     credit_i,
    input logic              [    LANES-1:0][K-1:0] requested_i,
    input rsf_ack_msg_t                          gnt_i            [LANES][K],
    input rsf_ack_msg_t                          acc_o            [LANES][K],
    input rsf_ack_msg_t                          cnf_i            [LANES][K],
    input logic              [        PTR_W-1:0] accept_ptr_i
);

  localparam int unsigned QUEUES = 2 * K;
  localparam int unsigned GHOST_W = 16;

  // ---------------------------------------------------------------- FIELDS
  typedef struct packed {
    logic                               valid;
    logic [MOD_W-1:0]                   om;
    logic [NUM_CLASSES-1:0][TAKE_W-1:0] take;
  } reservation_t;

  // A discard toward an OM out of service is a fill with drop set, planned like any other.
  typedef struct packed {
    logic [MAX_MODULES-1:0] valid;
    logic [MAX_MODULES-1:0] cls;
    logic [MAX_MODULES-1:0] drop;
  } fill_t;

  reservation_t [LANES-1:0] reservation;
  reservation_t bulk_s4;
  reservation_t bulk_s3;
  fill_t fill_s4;
  fill_t fill_s3;
  fill_t fill_s2;

  assign reservation = reservation_i;
  assign bulk_s4 = bulk_s4_i;
  assign bulk_s3 = bulk_s3_i;
  assign fill_s4 = fill_s4_i;
  assign fill_s3 = fill_s3_i;
  assign fill_s2 = fill_s2_i;

  function automatic logic [GHOST_W-1:0] fill_cells(fill_t fill, int unsigned q);
    return GHOST_W'(fill.valid[q/2] && fill.cls[q/2] == q[0]);
  endfunction

  function automatic logic [GHOST_W-1:0] held_cells(reservation_t held, int unsigned q);
    return (held.valid && 32'(held.om) == q / 2) ? GHOST_W'(held.take[q%2]) : '0;
  endfunction

  // ---------------------------------------------------------------- QUEUED CELLS
  // queued_q counts, per unicast queue, the cells reported by the input buffer and not yet
  // handed out in a plan, with the cut cells given back. It is what PV and every cell held
  // between the fill or the accept and the plan must add up to.
  logic [QUEUES-1:0][GHOST_W-1:0] queued_q;
  logic [QUEUES-1:0][GHOST_W-1:0] planned;
  // verilator lint_off UNUSEDSIGNAL
  // Read only by the proof harness, which bounds the credit by it.
  logic [QUEUES-1:0][GHOST_W-1:0] planned_q;
  // verilator lint_on UNUSEDSIGNAL
  logic [QUEUES-1:0][GHOST_W-1:0] held;

  always_comb begin
    for (int q = 0; q < QUEUES; q++) begin
      planned[q] = '0;
      if (plan_valid_o) begin
        if (plan_o.direct_valid[q/2] && plan_o.direct_cls[q/2] == q[0]) planned[q] += 1'b1;
        if (plan_o.bulk_valid && 32'(plan_o.bulk_om) == q / 2) begin
          planned[q] += GHOST_W'(plan_o.bulk_count[q%2]);
        end
      end
      held[q] = GHOST_W'(pv_i[q]) + held_cells(reservation[0], q) + held_cells(reservation[1], q)
          + fill_cells(fill_s4, q) + fill_cells(fill_s3, q) + held_cells(bulk_s4, q);
      if (phase_i == 2'd1) held[q] += fill_cells(fill_s2, q) + held_cells(bulk_s3, q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q  <= '0;
      planned_q <= '0;
    end else begin
      for (int q = 0; q < QUEUES; q++) begin
        if (phase_i == 2'd1) begin
          queued_q[q]  <= queued_q[q] - planned[q];
          planned_q[q] <= planned[q];
        end
        if (phase_i == 2'd3) begin
          queued_q[q] <= queued_q[q] + GHOST_W'(enq_counts_i.count[q])
              + (credit_valid_i ? GHOST_W'(credit_i.count[q]) : '0);
        end
      end
    end
  end

  for (genvar q = 0; q < QUEUES; q++) begin : g_queue
    // Nothing is planned that was not queued, so the count stays non-negative.
    a_planned_within_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !queued_q[q][GHOST_W-1]);

    // Every queued cell is in PV, in a reservation, in a fill or in a committed bulk.
    // PV never holds more than is queued, so it never went below zero.
    a_pv_within_queued :
    assert property (@(posedge clk_i) disable iff (!rst_ni) GHOST_W'(pv_i[q]) <= queued_q[q]);

    a_cells_conserved :
    assert property (@(posedge clk_i) disable iff (!rst_ni) held[q] == queued_q[q]);
  end

  // ---------------------------------------------------------------- COMMITS
  // A reservation reaches the plan only after a confirm with good parity from its OM on its
  // lane. Lane 0 commits into bulk_s4 and lane 1 into bulk_s3 at phase 0.
  logic [LANES-1:0] confirmed;
  logic [LANES-1:0] confirmed_q;
  reservation_t [LANES-1:0] reservation_q;
  reservation_t bulk_s4_q;
  logic [PTR_W-1:0] ptr_q;

  for (genvar l = 0; l < LANES; l++) begin : g_confirmed
    rsf_ack_msg_t confirm;

    assign confirm = cnf_i[l][reservation[l].om[PTR_W-1:0]];
    assign confirmed[l] = phase_i == 2'd0 && reservation[l].valid && confirm.valid
        && !(^confirm);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      confirmed_q   <= '0;
      reservation_q <= '0;
      bulk_s4_q     <= '0;
      ptr_q         <= '0;
    end else begin
      confirmed_q   <= confirmed;
      reservation_q <= reservation;
      bulk_s4_q     <= bulk_s4;
      ptr_q         <= accept_ptr_i;
    end
  end

  a_lane0_commit_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_i != 2'd1 || bulk_s4 == (confirmed_q[0] ? reservation_q[0] : '0));

  a_lane1_commit_confirmed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase_i != 2'd1 || bulk_s3 == (confirmed_q[1] ? reservation_q[1] : bulk_s4_q));

  a_one_bulk_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(confirmed[1] && bulk_s4.valid));

  // The accept pointer moves only on a lane 0 commit, to one beyond its OM.
  logic [PTR_W-1:0] beyond;

  assign beyond = (32'(reservation_q[0].om) == K - 1) ? '0 : PTR_W'(reservation_q[0].om + 1'b1);

  a_pointer_on_commit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      accept_ptr_i == (confirmed_q[0] ? beyond : ptr_q));

  // ---------------------------------------------------------------- PLAN VALID
  a_plan_valid_in_phase1 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      plan_valid_o == (phase_i == 2'd1 && (fill_s2.valid != '0 || bulk_s3.valid)));

  // ---------------------------------------------------------------- ACCEPTS
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    logic [K-1:0] accepted;

    for (genvar j = 0; j < K; j++) begin : g_om
      assign accepted[j] = acc_o[l][j].valid;

      a_accept_granted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !accepted[j] || phase_i == 2'd2 && requested_i[l][j] && gnt_i[l][j].valid
          && !(^gnt_i[l][j]));

      a_accept_parity :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !(^acc_o[l][j]));
    end

    c_commit :
    cover property (@(posedge clk_i) disable iff (!rst_ni) confirmed[l]);

    a_one_accept_per_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (accepted & (accepted - 1'b1)) == '0);
  end

  // Both lanes accept one OM in the same cycle, which is where the lane 0 bulk shrinks.
  c_both_lanes_one_om :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      g_lane[0].accepted != '0 && g_lane[0].accepted == g_lane[1].accepted);

endmodule

bind rsf_input_arbiter rsf_input_arbiter_sva #(
    .K   (K),
    .PV_W(PV_W)
) u_input_arbiter_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase_i),
    .pv_i          (pv),
    .reservation_i (reservation),
    .fill_s4_i     (fill_s4),
    .fill_s3_i     (fill_s3),
    .fill_s2_i     (fill_s2),
    .bulk_s4_i     (bulk_s4),
    .bulk_s3_i     (bulk_s3),
    .plan_valid_o  (plan_valid_o),
    .plan_o        (plan_o),
    .enq_counts_i  (enq_counts_i),
    .credit_valid_i(credit_valid_i),
    .credit_i      (credit_i),
    .requested_i   (requested),
    .gnt_i         (gnt_i),
    .acc_o         (acc_o),
    .cnf_i         (cnf_i),
    .accept_ptr_i  (accept_ptr)
);
