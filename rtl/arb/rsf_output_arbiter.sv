// Output arbiter: grants on both lanes, confirms and the grant pointer.
module rsf_output_arbiter
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned MSG_KINDS = 5
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [MOD_W-1:0] om_index_i,
    input logic [1:0] phase_i,
    // verilator lint_off UNUSEDSIGNAL
    // Only the mode bits, the CM mask and this OM's service bit are read.
    input rsf_ctrl_t ctrl_i,
    input rsf_mask_t mask_i,
    // verilator lint_on UNUSEDSIGNAL
    input rsf_req_msg_t req_i[LANES][CFG.modules],
    output rsf_ack_msg_t gnt_o[LANES][CFG.modules],
    input rsf_ack_msg_t acc_i[LANES][CFG.modules],
    output rsf_ack_msg_t cnf_o[LANES][CFG.modules],
    input logic xoff_i[NUM_CLASSES],
    // verilator lint_off UNUSEDSIGNAL
    // A write of any value clears a counter, and the upper address bits are decoded outside.
    input reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t reg_rsp_o,
    output logic [MSG_KINDS-1:0] parity_error_o  // by message kind, request in bit 0
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned PTR_W = $clog2(K);
  localparam int unsigned LEVELS = 2 ** COUNT_W - 1;
  localparam int unsigned ERR_W = $clog2(2 * LANES * K + 1);
  localparam int unsigned EVENT_W = $clog2(LANES + 1);
  localparam int unsigned LANE0 = 0;
  localparam int unsigned LANE1 = 1;

  // ---------------------------------------------------------------- TYPES
  typedef struct packed {
    logic               eager;
    logic               two_iter;
    logic [COUNT_W-1:0] y;
    logic               in_service;
  } settings_t;

  typedef struct packed {
    logic             valid;
    logic [PTR_W-1:0] im;
  } grant_t;

  // ---------------------------------------------------------------- PHASES
  logic phase0;
  logic phase1;
  logic phase3;

  assign phase0 = phase_i == 2'd0;
  assign phase1 = phase_i == 2'd1;
  assign phase3 = phase_i == 2'd3;

  // ---------------------------------------------------------------- SETTINGS
  // Lane 0 grants under the settings of this slot, lane 1 under those of the
  // slot where its iteration 1 ran.
  settings_t now_settings;
  settings_t cur_settings;
  settings_t prev_settings;
  logic [NUM_CLASSES-1:0] xoff_q;
  logic all_xoff;

  assign now_settings.eager = ctrl_i.eager;
  assign now_settings.two_iter = ctrl_i.two_iter;
  assign now_settings.y = COUNT_W'(popcount8({1'b0, mask_i.cm} & 8'((1 << CFG.cms) - 1)));
  assign now_settings.in_service = mask_i.om[om_index_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_settings  <= '0;
      prev_settings <= '0;
    end else if (phase0) begin
      cur_settings  <= now_settings;
      prev_settings <= cur_settings;
    end
  end

  // The input arbiters see this xoff through one network register at phase 0,
  // so take the same sample here at phase 3.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      xoff_q <= '0;
    end else if (phase3) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        xoff_q[c] <= xoff_i[c];
      end
    end
  end

  assign all_xoff = &xoff_q;

  // ---------------------------------------------------------------- MESSAGE CHECKS
  logic [LANES-1:0][K-1:0] req_bad;
  logic [LANES-1:0][K-1:0] acc_bad;
  logic [LANES-1:0][K-1:0] req_ok;
  logic [LANES-1:0][K-1:0] acc_ok;

  for (genvar l = 0; l < LANES; l++) begin : g_check
    for (genvar i = 0; i < K; i++) begin : g_im
      assign req_bad[l][i] = ^req_i[l][i];
      assign acc_bad[l][i] = ^acc_i[l][i];
      assign req_ok[l][i]  = req_i[l][i].valid && !req_bad[l][i];
      assign acc_ok[l][i]  = acc_i[l][i].valid && !acc_bad[l][i];
    end
  end

  // ---------------------------------------------------------------- GRANT
  logic [PTR_W-1:0] grant_ptr;
  logic matched0;
  logic [LANES-1:0] lane_open;
  settings_t [LANES-1:0] lane_settings;
  grant_t [LANES-1:0] grant_now;
  grant_t [LANES-1:0] grant_q;
  logic [LANES-1:0][K-1:0] grant_onehot;

  assign lane_settings[LANE0] = cur_settings;
  assign lane_settings[LANE1] = prev_settings;
  assign lane_open[LANE0] = phase1 && cur_settings.in_service && !all_xoff;
  assign lane_open[LANE1] = phase1 && prev_settings.two_iter && prev_settings.in_service &&
      !all_xoff && !matched0;

  for (genvar l = 0; l < LANES; l++) begin : g_grant
    // Threshold mode picks among all requesters
    logic any_valid;
    logic [PTR_W-1:0] any_im;
    logic [K-1:0] any_onehot;

    rsf_rr_pick #(
        .N(K)
    ) u_any (
        .req_i(req_ok[l]),
        .ptr_i(grant_ptr),
        .valid_o(any_valid),
        .index_o(any_im),
        .onehot_o(any_onehot)
    );

    // Eager mode sorts the requests by count, capped at y, and picks in every
    // level at once. Only the final select waits for the highest level, which
    // keeps the compare-then-pick cone to one pick deep.
    logic [LEVELS:1][K-1:0] level_req;
    logic [LEVELS:1] level_valid;
    logic [LEVELS:1][PTR_W-1:0] level_im;
    logic [LEVELS:1][K-1:0] level_onehot;

    for (genvar c = 1; c <= LEVELS; c++) begin : g_level
      logic below_y;
      logic at_y;

      if (c < LEVELS) begin : g_below
        assign below_y = COUNT_W'(c) < lane_settings[l].y;
      end else begin : g_top
        assign below_y = 1'b0;
      end
      assign at_y = COUNT_W'(c) == lane_settings[l].y;

      for (genvar i = 0; i < K; i++) begin : g_im
        assign level_req[c][i] = req_ok[l][i] &&
            (below_y ? req_i[l][i].count == COUNT_W'(c) : at_y && req_i[l][i].count >= COUNT_W'(c));
      end

      rsf_rr_pick #(
          .N(K)
      ) u_level (
          .req_i(level_req[c]),
          .ptr_i(grant_ptr),
          .valid_o(level_valid[c]),
          .index_o(level_im[c]),
          .onehot_o(level_onehot[c])
      );
    end

    logic eager_valid;
    logic [PTR_W-1:0] eager_im;
    logic [K-1:0] eager_onehot;

    always_comb begin
      eager_valid  = 1'b0;
      eager_im     = '0;
      eager_onehot = '0;
      for (int c = LEVELS; c >= 1; c--) begin
        if (!eager_valid && level_valid[c]) begin
          eager_valid  = 1'b1;
          eager_im     = level_im[c];
          eager_onehot = level_onehot[c];
        end
      end
    end

    assign grant_now[l].valid = lane_open[l] && (lane_settings[l].eager ? eager_valid : any_valid);
    assign grant_now[l].im = lane_settings[l].eager ? eager_im : any_im;
    assign grant_onehot[l] = grant_now[l].valid ?
        (lane_settings[l].eager ? eager_onehot : any_onehot) : '0;

    for (genvar i = 0; i < K; i++) begin : g_out
      assign gnt_o[l][i].valid  = grant_onehot[l][i];
      assign gnt_o[l][i].parity = grant_onehot[l][i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q <= '0;
    end else if (phase1) begin
      grant_q <= grant_now;
    end else if (phase3) begin
      grant_q <= '0;
    end
  end

  // ---------------------------------------------------------------- CONFIRM
  logic [LANES-1:0] confirm;

  for (genvar l = 0; l < LANES; l++) begin : g_confirm
    assign confirm[l] = phase3 && grant_q[l].valid && acc_ok[l][grant_q[l].im];

    for (genvar i = 0; i < K; i++) begin : g_out
      assign cnf_o[l][i].valid  = confirm[l] && grant_q[l].im == PTR_W'(i);
      assign cnf_o[l][i].parity = confirm[l] && grant_q[l].im == PTR_W'(i);
    end
  end

  // matched0 tells lane 1 of the next slot that iteration 1 already took this OM.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      matched0  <= 1'b0;
      grant_ptr <= '0;
    end else if (phase3) begin
      matched0 <= confirm[LANE0];
      if (confirm[LANE0]) begin
        grant_ptr <= grant_q[LANE0].im == PTR_W'(K - 1) ? '0 : grant_q[LANE0].im + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- EVENT COUNTERS
  logic [EVENT_W-1:0] grants_q;
  logic [EVENT_W-1:0] confirms_q;
  logic [ERR_W-1:0] parity_errors;
  logic [ERR_W-1:0] parity_errors_q;
  logic [MSG_KINDS-1:0] parity_kinds;

  always_comb begin
    parity_errors = '0;
    for (int l = 0; l < LANES; l++) begin
      for (int i = 0; i < K; i++) begin
        parity_errors += ERR_W'(req_bad[l][i]) + ERR_W'(acc_bad[l][i]);
      end
    end
  end

  // Bit k - 1 stands for message kind k of the network's injection.
  always_comb begin
    parity_kinds = '0;
    parity_kinds[0] = req_bad != '0;
    parity_kinds[2] = acc_bad != '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grants_q <= '0;
      confirms_q <= '0;
      parity_errors_q <= '0;
      parity_error_o <= '0;
    end else begin
      parity_error_o <= parity_kinds;
      grants_q <= EVENT_W'(grant_now[LANE0].valid) + EVENT_W'(grant_now[LANE1].valid);
      confirms_q <= EVENT_W'(confirm[LANE0]) + EVENT_W'(confirm[LANE1]);
      parity_errors_q <= parity_errors;
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  localparam logic [11:0] REG_GRANT_PTR = 12'h00c;

  localparam int unsigned COUNTERS = 3;

  logic [11:0] reg_offset;
  logic counter_hit;
  logic [COUNTERS-1:0] counter_clear;
  logic [COUNTERS-1:0][31:0] counter_value;
  logic [31:0] grants_value;
  logic [31:0] confirms_value;
  logic [31:0] parity_errors_value;

  assign reg_offset  = reg_req_i.addr[11:0];
  assign counter_hit = reg_offset < 12'(4 * COUNTERS) && reg_offset[1:0] == 2'b00;

  rsf_counter #(
      .STEP_W(EVENT_W)
  ) u_grants (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[0]),
      .step_i (grants_q),
      .value_o(grants_value)
  );

  rsf_counter #(
      .STEP_W(EVENT_W)
  ) u_confirms (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[1]),
      .step_i (confirms_q),
      .value_o(confirms_value)
  );

  rsf_counter #(
      .STEP_W(ERR_W)
  ) u_msg_parity_errors (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(counter_clear[2]),
      .step_i (parity_errors_q),
      .value_o(parity_errors_value)
  );

  assign counter_value = {parity_errors_value, confirms_value, grants_value};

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
      .status_hit_i   (reg_offset == REG_GRANT_PTR),
      .status_data_i  (32'(grant_ptr)),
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

  for (genvar l = 0; l < LANES; l++) begin : g_lane_checks
    for (genvar i = 0; i < K; i++) begin : g_im
      a_grant_phase :
      assert property (gnt_o[l][i].valid |-> phase1);

      a_confirm_phase :
      assert property (cnf_o[l][i].valid |-> phase3);
    end

    a_one_grant :
    assert property ($onehot0(grant_onehot[l]));

    a_grant_requested :
    assert property (grant_now[l].valid |-> req_ok[l][grant_now[l].im]);
  end

  // Lane 0 confirms slot T at phase 3 of T-5 and lane 1 at phase 3 of T-4.
  a_one_confirm_per_slot :
  assert property (confirm[LANE1] |-> !matched0)
  else $error("OM %0d confirms two IMs for one slot", om_index_i);

  // Eager grants go to a count, capped at y, that no other request exceeds
  function automatic logic [COUNT_W-1:0] capped(logic [COUNT_W-1:0] count, logic [COUNT_W-1:0] y);
    return count > y ? y : count;
  endfunction

  logic [LANES-1:0] largest_ok;

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      largest_ok[l] = 1'b1;
      for (int i = 0; i < K; i++) begin
        if (req_ok[l][i] && capped(
                req_i[l][i].count, lane_settings[l].y
            ) > capped(
                req_i[l][grant_now[l].im].count, lane_settings[l].y
            )) begin
          largest_ok[l] = 1'b0;
        end
      end
    end
  end

  for (genvar l = 0; l < LANES; l++) begin : g_eager_checks
    a_eager_largest :
    assert property (grant_now[l].valid && lane_settings[l].eager |-> largest_ok[l])
    else $error("OM %0d eager grant on lane %0d is not the largest count", om_index_i, l);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
