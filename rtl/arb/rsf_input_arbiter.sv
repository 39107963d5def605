// Input arbiter: queue counters, direct-link fill, requests, accepts and the slot plan.
module rsf_input_arbiter
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned MSG_KINDS = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [MOD_W-1:0] im_index_i,
    input logic [1:0] phase_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the mode bits of the settings and this IM's row of the masks are read.
    input rsf_ctrl_t ctrl_i,
    input rsf_mask_t mask_i,
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // The multicast queues keep no PV, so their counts are not read.
    input rsf_queue_counts_t enq_counts_i,
    input rsf_queue_counts_t credit_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic plan_valid_o,
    output rsf_plan_t plan_o,
    input logic credit_valid_i,
    output rsf_req_msg_t req_o[LANES][CFG.modules],
    input rsf_ack_msg_t gnt_i[LANES][CFG.modules],
    output rsf_ack_msg_t acc_o[LANES][CFG.modules],
    input rsf_ack_msg_t cnf_i[LANES][CFG.modules],
    input rsf_xoff_msg_t xoff_i[CFG.modules],
    // verilator lint_off UNUSEDSIGNAL
    // Multicast heads are served by the input buffer, so these are not read.
    input logic mc_head_valid_i[NUM_CLASSES],
    input logic [7:0] mc_head_oms_i[NUM_CLASSES],
    // verilator lint_on UNUSEDSIGNAL
    // verilator lint_off UNUSEDSIGNAL
    // A write of any value clears a counter, and the upper address bits are decoded outside.
    input reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t reg_rsp_o,
    output logic [MSG_KINDS-1:0] parity_error_o  // by message kind, request in bit 0
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned PTR_W = $clog2(K);
  localparam int unsigned PV_W = 12;
  localparam int unsigned AVAIL_W = PV_W + 1;
  localparam int unsigned NEAR_W = 6;  // clipped open count, returns and fill
  localparam int unsigned TAKE_W = COUNT_W;
  localparam int unsigned ERR_W = $clog2(2 * LANES * K + K + 1);
  localparam int unsigned LANE1 = 1;
  localparam int unsigned LANE0 = 0;

  // ---------------------------------------------------------------- TYPES
  typedef struct packed {
    logic                   eager;
    logic                   two_iter;
    logic [COUNT_W-1:0]     y;
    logic [MAX_MODULES-1:0] direct;    // this IM's direct links in service
    logic [MAX_MODULES-1:0] om;
  } settings_t;

  typedef struct packed {
    logic               valid;
    logic [COUNT_W-1:0] count;
  } request_t;

  typedef struct packed {
    logic                               valid;
    logic [MOD_W-1:0]                   om;
    logic [NUM_CLASSES-1:0][TAKE_W-1:0] take;
  } reservation_t;

  typedef struct packed {
    logic [MAX_MODULES-1:0] valid;
    logic [MAX_MODULES-1:0] cls;
    logic [MAX_MODULES-1:0] drop;   // head discarded toward an OM out of service
  } fill_t;

  // ---------------------------------------------------------------- PHASES
  logic phase0;
  logic phase1;
  logic phase2;
  logic phase3;

  assign phase0 = phase_i == 2'd0;
  assign phase1 = phase_i == 2'd1;
  assign phase2 = phase_i == 2'd2;
  assign phase3 = phase_i == 2'd3;

  // ---------------------------------------------------------------- SETTINGS
  // now_settings is what iteration 1 starting in this phase 0 uses. Iteration 2
  // runs one slot later under the settings sampled for its iteration 1.
  settings_t now_settings;
  settings_t cur_settings;
  settings_t prev_settings;

  assign now_settings.eager = ctrl_i.eager;
  assign now_settings.two_iter = ctrl_i.two_iter;
  assign now_settings.y = COUNT_W'(popcount8({1'b0, mask_i.cm} & 8'((1 << CFG.cms) - 1)));
  assign now_settings.direct = mask_i.direct[im_index_i];
  assign now_settings.om = mask_i.om;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_settings  <= '0;
      prev_settings <= '0;
    end else if (phase0) begin
      cur_settings  <= now_settings;
      prev_settings <= cur_settings;
    end
  end

  // ---------------------------------------------------------------- MESSAGE CHECKS
  logic [K-1:0][NUM_CLASSES-1:0] xoff_now;
  logic [K-1:0][NUM_CLASSES-1:0] xoff_q;
  logic [LANES-1:0][K-1:0] gnt_ok;
  logic [LANES-1:0][K-1:0] cnf_ok;
  logic [LANES-1:0][K-1:0] gnt_bad;
  logic [LANES-1:0][K-1:0] cnf_bad;
  logic [K-1:0] xoff_bad;

  for (genvar j = 0; j < K; j++) begin : g_xoff_check
    assign xoff_bad[j] = ^xoff_i[j];
    assign xoff_now[j] = xoff_bad[j] ? '1 : xoff_i[j].xoff;
  end

  for (genvar l = 0; l < LANES; l++) begin : g_ack_check
    for (genvar j = 0; j < K; j++) begin : g_om
      assign gnt_bad[l][j] = ^gnt_i[l][j];
      assign cnf_bad[l][j] = ^cnf_i[l][j];
      assign gnt_ok[l][j]  = gnt_i[l][j].valid && !gnt_bad[l][j];
      assign cnf_ok[l][j]  = cnf_i[l][j].valid && !cnf_bad[l][j];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= '0;
    end else if (phase0) begin
      xoff_q <= xoff_now;
    end
  end

  // ---------------------------------------------------------------- QUEUE COUNTERS
  logic [IM_QUEUES-1:0][PV_W-1:0] pv;
  logic [2*K-1:0] fill_dec;
  logic [2*K-1:0][TAKE_W-1:0] return_inc0;
  logic [2*K-1:0][TAKE_W-1:0] return_inc1;
  logic [2*K-1:0][TAKE_W-1:0] reserve_dec0;
  logic [2*K-1:0][TAKE_W-1:0] reserve_dec1;
  logic [2*K-1:0][PV_W-1:0] pv_returned;
  logic [IM_QUEUES-1:0][PV_W-1:0] added;

  // A reservation returned in phase 0 is already counted by the fill and the
  // requests of that cycle, so the cells are not held back a slot.
  for (genvar q = 0; q < 2 * K; q++) begin : g_returned
    assign pv_returned[q] = pv[q] + PV_W'(return_inc0[q]) + PV_W'(return_inc1[q]);
  end

  // ---------------------------------------------------------------- FILL
  // The class sums of PV are registered at phase 3, so the phase 0 request adds only the
  // returned reservations to a selected sum. An OM out of service gets a discard instead of
  // a fill, class 0 first and whatever its xoff.
  //
  // A request only compares the open count with y (at most 7), so each registered count is
  // clipped at 8 before the xoff select, and the add of the returns and the fill is six bits
  // wide. A clipped 8 still leaves at least 7 after the fill.
  logic [K-1:0][AVAIL_W-1:0] sum_q;
  logic [K-1:0][NUM_CLASSES-1:0] waiting;
  logic [K-1:0][NUM_CLASSES-1:0] open_waiting;
  logic [K-1:0][NEAR_W-1:0] open_base;
  logic [K-1:0][NEAR_W-1:0] open_returned;
  logic [K-1:0][NEAR_W-1:0] after_fill;
  fill_t fill_now;

  function automatic logic [NEAR_W-1:0] clip(logic [AVAIL_W-1:0] cells);
    return cells[AVAIL_W-1:COUNT_W] != '0 ? NEAR_W'(2 ** COUNT_W) : NEAR_W'(cells[COUNT_W-1:0]);
  endfunction

  always_comb begin
    fill_now = '0;
    for (int j = 0; j < K; j++) begin
      open_returned[j] = '0;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        waiting[j][c] = pv[uq_index(j, c)] != '0 || return_inc0[uq_index(j, c)] != '0 ||
            return_inc1[uq_index(j, c)] != '0;
        open_waiting[j][c] = waiting[j][c] && !xoff_now[j][c];
        if (!xoff_now[j][c]) begin
          open_returned[j] = open_returned[j] + NEAR_W'(return_inc0[uq_index(j, c)]) +
              NEAR_W'(return_inc1[uq_index(j, c)]);
        end
      end
      unique case (xoff_now[j])
        2'b00:   open_base[j] = clip(sum_q[j]);
        2'b01:   open_base[j] = clip(AVAIL_W'(pv[uq_index(j, 1)]));
        2'b10:   open_base[j] = clip(AVAIL_W'(pv[uq_index(j, 0)]));
        default: open_base[j] = '0;
      endcase
      if (now_settings.om[j]) begin
        fill_now.valid[j] = now_settings.direct[j] && open_waiting[j] != '0;
        fill_now.cls[j]   = fill_now.valid[j] && !open_waiting[j][0];
      end else begin
        fill_now.valid[j] = waiting[j] != '0;
        fill_now.cls[j]   = fill_now.valid[j] && !waiting[j][0];
        fill_now.drop[j]  = fill_now.valid[j];
      end
      after_fill[j] = open_base[j] + open_returned[j] - NEAR_W'(fill_now.valid[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sum_q <= '0;
    end else if (phase3) begin
      for (int j = 0; j < K; j++) begin
        sum_q[j] <= AVAIL_W'(pv[uq_index(j, 0)] + added[uq_index(j, 0)]) +
            AVAIL_W'(pv[uq_index(j, 1)] + added[uq_index(j, 1)]);
      end
    end
  end

  // ---------------------------------------------------------------- REQUESTS
  function automatic request_t make_request(logic [AVAIL_W-1:0] cells, logic eager,
                                            logic [COUNT_W-1:0] y, logic direct_on, logic om_on);
    request_t request;
    logic at_least_y;
    logic [COUNT_W-1:0] low;
    low = cells[COUNT_W-1:0];
    at_least_y = cells[AVAIL_W-1:COUNT_W] != '0 || low >= y;
    request.count = at_least_y ? y : low;
    if (!eager && direct_on) begin
      request.valid = at_least_y;
    end else begin
      request.valid = cells != '0;
    end
    request.valid = request.valid && y != '0 && om_on;
    return request;
  endfunction

  // An IM joins iteration 2 of a slot only when it accepted nothing in
  // iteration 1 of that slot. A lost confirm therefore costs the slot.
  logic [LANES-1:0] confirmed;
  logic [LANES-1:0] commit;
  logic lane1_join;
  reservation_t [LANES-1:0] reservation;
  request_t [LANES-1:0][K-1:0] request_now;
  logic [LANES-1:0][K-1:0] requested;

  assign lane1_join = cur_settings.two_iter && !reservation[LANE0].valid;

  always_comb begin
    for (int j = 0; j < K; j++) begin
      request_now[LANE0][j] = make_request(
        AVAIL_W'(after_fill[j]),
        now_settings.eager,
        now_settings.y,
        now_settings.direct[j],
        now_settings.om[j]
      );
      request_now[LANE1][j] = make_request(
        AVAIL_W'(after_fill[j]),
        cur_settings.eager,
        cur_settings.y,
        cur_settings.direct[j],
        cur_settings.om[j]
      );
      request_now[LANE1][j].valid = request_now[LANE1][j].valid && lane1_join;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested <= '0;
    end else if (phase0) begin
      for (int l = 0; l < LANES; l++) begin
        for (int j = 0; j < K; j++) begin
          requested[l][j] <= request_now[l][j].valid;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_req_out
    for (genvar j = 0; j < K; j++) begin : g_om
      logic send;
      logic [COUNT_W-1:0] count;

      assign send = phase0 && request_now[l][j].valid;
      assign count = send ? request_now[l][j].count : '0;
      assign req_o[l][j].valid = send;
      assign req_o[l][j].count = count;
      assign req_o[l][j].parity = ^{send, count};
    end
  end

  // ---------------------------------------------------------------- OFFERS
  // PV is stable from the end of phase 0 to the accept, so the cells each
  // accept would reserve are worked out at phase 1 for every OM. Lane 1 takes
  // the bulk its slot's rule allows on the open cells. Lane 0 takes it on what
  // lane 1 leaves, which only differs when both lanes pick the same OM.
  typedef struct packed {
    logic [NUM_CLASSES-1:0][TAKE_W-1:0] lane1;
    logic [NUM_CLASSES-1:0][TAKE_W-1:0] lane0;
    logic [NUM_CLASSES-1:0][TAKE_W-1:0] lane0_after;
  } offer_t;

  function automatic logic [TAKE_W-1:0] take_class0(logic [PV_W-1:0] cells,
                                                    logic [COUNT_W-1:0] size, logic closed);
    logic [TAKE_W-1:0] take;
    if (closed) begin
      take = '0;
    end else if (cells[PV_W-1:COUNT_W] != '0 || cells[COUNT_W-1:0] >= size) begin
      take = size;
    end else begin
      take = cells[COUNT_W-1:0];
    end
    return take;
  endfunction

  function automatic logic [COUNT_W-1:0] bulk_size(request_t request);
    return request.valid ? request.count : '0;
  endfunction

  offer_t [K-1:0] offer_now;
  offer_t [K-1:0] offer;

  always_comb begin
    for (int j = 0; j < K; j++) begin
      logic [AVAIL_W-1:0] open_total;
      logic [AVAIL_W-1:0] rest;
      logic [COUNT_W-1:0] size1;
      logic [COUNT_W-1:0] size0;
      logic [COUNT_W-1:0] size0_after;
      logic [PV_W-1:0] class0;
      logic [PV_W-1:0] class0_after;

      class0 = pv[uq_index(j, 0)];
      open_total = AVAIL_W'(xoff_q[j][0] ? '0 : class0) +
          AVAIL_W'(xoff_q[j][1] ? '0 : pv[uq_index(j, 1)]);
      size1 = bulk_size(
        make_request(
          open_total,
          prev_settings.eager,
          prev_settings.y,
          prev_settings.direct[j],
          prev_settings.om[j])
      );
      size0 = bulk_size(
        make_request(
          open_total,
          cur_settings.eager,
          cur_settings.y,
          cur_settings.direct[j],
          cur_settings.om[j])
      );
      rest = open_total - AVAIL_W'(size1);
      size0_after = bulk_size(
        make_request(
          rest, cur_settings.eager, cur_settings.y, cur_settings.direct[j], cur_settings.om[j])
      );

      offer_now[j].lane1[0] = take_class0(class0, size1, xoff_q[j][0]);
      offer_now[j].lane1[1] = size1 - offer_now[j].lane1[0];
      offer_now[j].lane0[0] = take_class0(class0, size0, xoff_q[j][0]);
      offer_now[j].lane0[1] = size0 - offer_now[j].lane0[0];
      class0_after = class0 - PV_W'(offer_now[j].lane1[0]);
      offer_now[j].lane0_after[0] = take_class0(class0_after, size0_after, xoff_q[j][0]);
      offer_now[j].lane0_after[1] = size0_after - offer_now[j].lane0_after[0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer <= '0;
    end else if (phase1) begin
      offer <= offer_now;
    end
  end

  // ---------------------------------------------------------------- ACCEPT
  // Lane 1 serves the older slot and picks first. Lane 0 then picks among the
  // grants that the cells left over still support, and a grant that lost its
  // support is counted as declined.
  logic [PTR_W-1:0] accept_ptr;
  logic [LANES-1:0][K-1:0] granted;
  logic [LANES-1:0][K-1:0] eligible;
  logic [LANES-1:0] pick_valid;
  logic [LANES-1:0][PTR_W-1:0] pick_om;
  logic [LANES-1:0][K-1:0] pick_onehot;
  logic [K-1:0] lane0_supported;
  logic declined;
  reservation_t [LANES-1:0] reserve_now;

  for (genvar j = 0; j < K; j++) begin : g_eligible
    assign granted[LANE1][j] = phase2 && gnt_ok[LANE1][j] && requested[LANE1][j];
    assign granted[LANE0][j] = phase2 && gnt_ok[LANE0][j] && requested[LANE0][j];
    assign eligible[LANE1][j] = granted[LANE1][j] && offer[j].lane1 != '0;
    assign lane0_supported[j] = pick_onehot[LANE1][j] ? offer[j].lane0_after != '0 :
        offer[j].lane0 != '0;
    assign eligible[LANE0][j] = granted[LANE0][j] && lane0_supported[j];
  end

  for (genvar l = 0; l < LANES; l++) begin : g_accept
    rsf_rr_pick #(
        .N(K)
    ) u_pick (
        .req_i(eligible[l]),
        .ptr_i(accept_ptr),
        .valid_o(pick_valid[l]),
        .index_o(pick_om[l]),
        .onehot_o(pick_onehot[l])
    );

    for (genvar j = 0; j < K; j++) begin : g_out
      assign acc_o[l][j].valid  = pick_onehot[l][j];
      assign acc_o[l][j].parity = pick_onehot[l][j];
    end
  end

  assign declined = (granted[LANE0] & ~lane0_supported) != '0;

  always_comb begin
    reserve_now[LANE1].valid = pick_valid[LANE1];
    reserve_now[LANE1].om = MOD_W'(pick_om[LANE1]);
    reserve_now[LANE1].take = offer[pick_om[LANE1]].lane1;
    reserve_now[LANE0].valid = pick_valid[LANE0];
    reserve_now[LANE0].om = MOD_W'(pick_om[LANE0]);
    reserve_now[LANE0].take = pick_onehot[LANE1][pick_om[LANE0]] ?
        offer[pick_om[LANE0]].lane0_after : offer[pick_om[LANE0]].lane0;
  end

  // ---------------------------------------------------------------- RESERVATIONS
  // A reservation made at phase 2 waits for its confirm at the next phase 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation <= '0;
    end else if (phase2) begin
      reservation <= reserve_now;
    end else if (phase0) begin
      reservation <= '0;
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_commit
    assign confirmed[l] = reservation[l].valid && cnf_ok[l][reservation[l].om[PTR_W-1:0]];
    assign commit[l] = phase0 && confirmed[l];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accept_ptr <= '0;
    end else if (commit[LANE0]) begin
      accept_ptr <= reservation[LANE0].om[PTR_W-1:0] == PTR_W'(K - 1) ? '0 :
          reservation[LANE0].om[PTR_W-1:0] + 1'b1;
    end
  end

  // ---------------------------------------------------------------- COUNTER UPDATES
  // Returns are not gated by the phase, which keeps the phase decode and its fanout off the path
  // from the confirm to the request. A reservation is held only in phases 3 and 0, and every
  // reader of a return acts in phase 0 alone.
  always_comb begin
    fill_dec = '0;
    return_inc0 = '0;
    return_inc1 = '0;
    reserve_dec0 = '0;
    reserve_dec1 = '0;
    for (int j = 0; j < K; j++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        fill_dec[uq_index(j, c)] = fill_now.valid[j] && fill_now.cls[j] == c[0];
        if (reservation[LANE0].valid && !confirmed[LANE0] && reservation[LANE0].om == MOD_W'(j)) begin
          return_inc0[uq_index(j, c)] = reservation[LANE0].take[c];
        end
        if (reservation[LANE1].valid && !confirmed[LANE1] && reservation[LANE1].om == MOD_W'(j)) begin
          return_inc1[uq_index(j, c)] = reservation[LANE1].take[c];
        end
        if (pick_onehot[LANE0][j]) begin
          reserve_dec0[uq_index(j, c)] = reserve_now[LANE0].take[c];
        end
        if (pick_onehot[LANE1][j]) begin
          reserve_dec1[uq_index(j, c)] = reserve_now[LANE1].take[c];
        end
      end
    end
  end

  // Multicast cells are counted through their markers in the unicast queues, so the multicast
  // queues keep no PV.

  for (genvar q = 0; q < IM_QUEUES; q++) begin : g_pv
    if (q < 2 * K) begin : g_unicast
      assign added[q] = PV_W'(enq_counts_i.count[q]) +
          (credit_valid_i ? PV_W'(credit_i.count[q]) : '0);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          pv[q] <= '0;
        end else if (phase0) begin
          pv[q] <= pv_returned[q] - PV_W'(fill_dec[q]);
        end else if (phase2) begin
          pv[q] <= pv[q] - PV_W'(reserve_dec0[q]) - PV_W'(reserve_dec1[q]);
        end else if (phase3) begin
          pv[q] <= pv[q] + added[q];
        end
      end
    end else begin : g_unused
      assign added[q] = '0;
      assign pv[q] = '0;
    end
  end

  // ---------------------------------------------------------------- PLAN
  // Fills wait two slots and bulk commits one, so that slot T is complete at
  // phase 1 of T-3.
  fill_t fill_s4;
  fill_t fill_s3;
  fill_t fill_s2;
  reservation_t bulk_s4;
  reservation_t bulk_s3_next;
  reservation_t bulk_s3;
  logic plan_valid_q;

  assign bulk_s3_next = commit[LANE1] ? reservation[LANE1] : bulk_s4;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_s4 <= '0;
      fill_s3 <= '0;
      fill_s2 <= '0;
      bulk_s4 <= '0;
      bulk_s3 <= '0;
    end else if (phase0) begin
      fill_s4 <= fill_now;
      fill_s3 <= fill_s4;
      fill_s2 <= fill_s3;
      bulk_s4 <= commit[LANE0] ? reservation[LANE0] : '0;
      bulk_s3 <= bulk_s3_next;
    end
  end

  // The plan valid is worked out at phase 0 from the plan that fill_s2 and bulk_s3 take at
  // that edge, so that it leaves a flop in phase 1 instead of starting at the phase decode.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plan_valid_q <= 1'b0;
    end else begin
      plan_valid_q <= phase0 && (fill_s3.valid != '0 || bulk_s3_next.valid);
    end
  end

  assign plan_valid_o = plan_valid_q;
  assign plan_o.direct_valid = fill_s2.valid;
  assign plan_o.direct_cls = fill_s2.cls;
  assign plan_o.direct_mcast = '0;
  assign plan_o.direct_drop = fill_s2.drop;
  assign plan_o.bulk_valid = bulk_s3.valid;
  assign plan_o.bulk_om = bulk_s3.om;
  assign plan_o.bulk_count = bulk_s3.take;

  // ---------------------------------------------------------------- EVENT COUNTERS
  logic [ERR_W-1:0] parity_errors;
  logic [ERR_W-1:0] parity_errors_q;
  logic [LANES-1:0] match_q;
  logic declined_q;
  logic [MSG_KINDS-1:0] parity_kinds;

  always_comb begin
    parity_errors = '0;
    for (int j = 0; j < K; j++) begin
      parity_errors += ERR_W'(xoff_bad[j]);
      for (int l = 0; l < LANES; l++) begin
        parity_errors += ERR_W'(gnt_bad[l][j]) + ERR_W'(cnf_bad[l][j]);
      end
    end
  end

  // Bit k - 1 stands for message kind k of the network's injection.
  always_comb begin
    parity_kinds = '0;
    parity_kinds[1] = gnt_bad != '0;
    parity_kinds[3] = cnf_bad != '0;
    parity_kinds[4] = xoff_bad != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_errors_q <= '0;
      parity_error_o <= '0;
      match_q <= '0;
      declined_q <= 1'b0;
    end else begin
      parity_errors_q <= parity_errors;
      parity_error_o <= parity_kinds;
      match_q <= commit;
      declined_q <= declined;
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  localparam logic [11:0] REG_ACCEPT_PTR = 12'h010;
  localparam logic [11:0] REG_PV_BASE = 12'h100;
  localparam logic [11:0] REG_PV_LAST = REG_PV_BASE + 12'(4 * (IM_QUEUES - 1));

  localparam int unsigned COUNTERS = 4;

  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0][31:0] counter_value;
  logic [11:0] reg_offset;
  logic [4:0] pv_index;
  logic counter_hit;
  logic pv_hit;
  logic status_hit;
  logic [31:0] status_data;

  assign reg_offset = reg_req_i.addr[11:0];
  assign pv_index = reg_offset[6:2];

  // Counters sit at the first four words, so the word index is the counter index.
  assign counter_hit = reg_offset < 12'(4 * COUNTERS) && reg_offset[1:0] == 2'b00;
  assign pv_hit = reg_offset >= REG_PV_BASE && reg_offset <= REG_PV_LAST
      && reg_offset[1:0] == 2'b00;
  assign status_hit = reg_offset == REG_ACCEPT_PTR || pv_hit;
  assign status_data = pv_hit ? 32'(pv[pv_index]) : 32'(accept_ptr);

  rsf_counter #(
      .STEP_W(1)
  ) u_lane0_matches (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[0]),
      .step_i (match_q[LANE0]),
      .value_o(counter_value[0])
  );

  rsf_counter #(
      .STEP_W(1)
  ) u_lane1_matches (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[1]),
      .step_i (match_q[LANE1]),
      .value_o(counter_value[1])
  );

  rsf_counter #(
      .STEP_W(1)
  ) u_declined_grants (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[2]),
      .step_i (declined_q),
      .value_o(counter_value[2])
  );

  rsf_counter #(
      .STEP_W(ERR_W)
  ) u_msg_parity_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[3]),
      .step_i (parity_errors_q),
      .value_o(counter_value[3])
  );

  rsf_reg_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (COUNTERS)
  ) u_reg_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .counter_hit_i  (counter_hit),
      .counter_index_i(32'(reg_offset[3:2])),
      .counter_value_i(counter_value),
      .status_hit_i   (status_hit),
      .status_data_i  (status_data),
      .counter_clear_o(counter_clear),
      .reg_rsp_o      (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni on the clock, which is what Verilator reports as a mixed use.
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar q = 0; q < 2 * K; q++) begin : g_pv_checks
    a_fill_no_underflow :
    assert property (phase0 |-> pv_returned[q] >= PV_W'(fill_dec[q]))
    else $error("PV %0d underflows at the fill", q);

    a_reserve_no_underflow :
    assert property (phase2 |-> 32'(pv[q]) >= 32'(reserve_dec0[q]) + 32'(reserve_dec1[q]))
    else $error("PV %0d underflows at the accept", q);
  end

  for (genvar q = 0; q < IM_QUEUES; q++) begin : g_overflow_checks
    a_add_no_overflow :
    assert property (phase3 |-> 32'(pv[q]) + 32'(added[q]) < 2 ** PV_W)
    else $error("PV %0d overflows", q);
  end

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    for (genvar j = 0; j < K; j++) begin : g_om
      a_request_phase :
      assert property (req_o[l][j].valid |-> phase0);

      a_accept_phase :
      assert property (acc_o[l][j].valid |-> phase2);
    end
  end

  a_one_bulk_per_slot :
  assert property (commit[LANE1] |-> !bulk_s4.valid)
  else $error("IM %0d commits two bulks for one slot", im_index_i);

  a_lane1_needs_iteration2 :
  assert property (commit[LANE1] |-> prev_settings.two_iter);

  // The phase must step by one every cycle for the early plan valid to match its plan.
  a_plan_valid_in_phase1 :
  assert property (plan_valid_o == (phase1 && (fill_s2.valid != '0 || bulk_s3.valid)))
  else $error("IM %0d plan valid does not match the plan of phase 1", im_index_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
