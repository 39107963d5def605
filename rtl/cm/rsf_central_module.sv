// Bufferless central-module crossbar set per slot by setup messages.
module rsf_central_module
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned K         = CFG.modules,
    localparam int unsigned ERR_W     = 2 * K + 1
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic           [ CM_W-1:0] cm_index_i,
    input  logic           [      1:0] phase_i,
    input  rsf_mask_t                  mask_i,
    input  rsf_link_beat_t             in_i      [K],
    input  rsf_cm_setup_t              setup_i   [K],
    output rsf_link_beat_t             out_o     [K],
    input  reg_req_t                   reg_req_i,
    output reg_rsp_t                   reg_rsp_o,
    output logic           [ERR_W-1:0] err_o
);

  localparam int unsigned INPUT_W = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned TAG_BYTES = SIDE_W / 8;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam logic [31:0] CRC_START = 32'hFFFFFFFF;
  localparam logic [31:0] CRC_INVERT = 32'hFFFFFFFF;
  localparam logic [1:0] LAST_BEAT = 2'(BEATS - 1);
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  // Counter indices, one word each from offset 0
  typedef enum int unsigned {
    CNT_FORWARDED = 0,
    CNT_PARITY    = 1,
    CNT_COLLISION = 2,
    CNT_NO_SETUP  = 3,
    CNT_CHECK     = 4,
    CNT_MASKED    = 5
  } counter_e;

  localparam int unsigned GLOBAL_COUNTERS = 6;
  localparam int unsigned CNT_SETUP_ERRORS = GLOBAL_COUNTERS;
  localparam int unsigned LINK_COUNTERS = GLOBAL_COUNTERS + 1;
  localparam int unsigned COUNTERS = LINK_COUNTERS + K;
  localparam logic [7:0] STATUS_OFFSET = 8'h18;
  localparam logic [7:0] SETUP_ERRORS_OFFSET = 8'h1C;
  localparam logic [7:0] LINK_OFFSET = 8'h20;
  localparam int unsigned INC_W = $clog2(K + 1);

  // ---------------------------------------------------------------- INPUT STAGE
  rsf_link_beat_t in_q[K];
  rsf_cm_setup_t setup_q[K];
  logic [1:0] in_beat;  // beat held in in_q

  assign in_beat = phase_i - 2'd1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < K; i++) begin
        in_q[i]    <= IDLE_BEAT;
        setup_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < K; i++) begin
        in_q[i] <= in_i[i];
        if (phase_i == 2'd3) begin
          setup_q[i] <= setup_i[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------- CROSSBAR SETUP
  // The setups registered in phase 3 are decoded in phase 0 and take effect from phase 1, when
  // beat 0 of the slot sits in in_q.
  logic [K-1:0] setup_good;
  logic [K-1:0] setup_bad_parity;
  logic [K-1:0][K-1:0] claim;  // [output][input]
  logic [K-1:0] input_collided;
  logic [K-1:0] route_valid_d;
  logic [K-1:0][INPUT_W-1:0] route_input_d;

  logic [K-1:0] route_valid_q;
  logic [K-1:0][INPUT_W-1:0] route_input_q;
  logic [K-1:0] parity_drop_q;
  logic [K-1:0] collided_q;
  logic [K-1:0] has_setup_q;
  logic [K-1:0][MOD_W-1:0] setup_om_q;

  always_comb begin
    claim = '0;
    for (int i = 0; i < K; i++) begin
      setup_bad_parity[i] = ^{setup_q[i].valid, setup_q[i].dest_om, setup_q[i].parity};
      setup_good[i] = setup_q[i].valid && !setup_bad_parity[i] && 32'(setup_q[i].dest_om) < K;
      for (int j = 0; j < K; j++) begin
        claim[j][i] = setup_good[i] && 32'(setup_q[i].dest_om) == j;
      end
    end
    input_collided = '0;
    for (int j = 0; j < K; j++) begin
      route_valid_d[j] = (claim[j] != '0) && ((claim[j] & (claim[j] - 1'b1)) == '0);
      route_input_d[j] = '0;
      for (int i = 0; i < K; i++) begin
        if (claim[j][i]) begin
          route_input_d[j] = INPUT_W'(i);
        end
      end
      if ((claim[j] & (claim[j] - 1'b1)) != '0) begin
        input_collided |= claim[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      route_valid_q <= '0;
      route_input_q <= '0;
      parity_drop_q <= '0;
      collided_q    <= '0;
      has_setup_q   <= '0;
      setup_om_q    <= '0;
    end else if (phase_i == 2'd0) begin
      route_valid_q <= route_valid_d;
      route_input_q <= route_input_d;
      parity_drop_q <= setup_bad_parity;
      collided_q    <= input_collided;
      has_setup_q   <= setup_good;
      for (int i = 0; i < K; i++) begin
        setup_om_q[i] <= setup_q[i].dest_om;
      end
    end
  end

  // ---------------------------------------------------------------- LINK MONITOR AND CHECKS
  logic [K-1:0] cell_q;  // beat 0 of this slot was a cell
  logic [K-1:0] tag_ok_q;
  logic [K-1:0][31:0] crc_q;
  logic [K-1:0][31:0] crc_tag;
  logic [K-1:0][31:0] crc_next;
  logic [K-1:0] link_error;
  logic [K-1:0] side_error;
  logic [K-1:0] check_fail;  // valid with beat 3 in in_q
  logic middle_beat;  // beat 1 or 2 in in_q
  logic [K-1:0] starts_cell;
  rsf_tag_t in_tag[K];

  assign middle_beat = in_beat == 2'd1 || in_beat == 2'd2;

  for (genvar i = 0; i < K; i++) begin : g_check
    // The tag bytes enter the CRC ahead of the data, so beat 0 takes the tag step and then the
    // same data step as beats 1 to 3.
    rsf_crc32 #(
        .BYTES(TAG_BYTES)
    ) u_crc_tag (
        .crc_i (CRC_START),
        .data_i(in_q[i].side),
        .crc_o (crc_tag[i])
    );

    rsf_crc32 #(
        .BYTES(BEAT_BYTES)
    ) u_crc_step (
        .crc_i ((in_beat == '0) ? crc_tag[i] : crc_q[i]),
        .data_i(in_q[i].data),
        .crc_o (crc_next[i])
    );

    assign in_tag[i] = in_q[i].side;
    assign starts_cell[i] = in_beat == '0 && in_q[i].kind == LINK_CELL;
    assign check_fail[i] = cell_q[i]
        && (!tag_ok_q[i] || (crc_next[i] ^ CRC_INVERT) != in_q[i].side[31:0]);
    assign side_error[i] = middle_beat && in_q[i].side != '0;

    always_comb begin
      unique case (in_q[i].kind)
        LINK_CELL: link_error[i] = (in_beat != '0 && !cell_q[i]) || side_error[i];
        LINK_IDLE: begin
          link_error[i] = in_q[i].data != IDLE_DATA || in_q[i].side != IDLE_SIDE
              || (in_beat != '0 && cell_q[i]);
        end
        default:   link_error[i] = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q   <= '0;
      tag_ok_q <= '0;
      crc_q    <= '0;
    end else begin
      for (int i = 0; i < K; i++) begin
        crc_q[i] <= crc_next[i];
        if (in_beat == '0) begin
          cell_q[i]   <= starts_cell[i];
          tag_ok_q[i] <= in_tag[i].dest_om == setup_om_q[i];
        end
      end
    end
  end

  // ---------------------------------------------------------------- OUTPUT STAGE
  rsf_link_beat_t out_d[K];
  rsf_link_beat_t out_q[K];
  logic [K-1:0] input_routed;

  always_comb begin
    input_routed = '0;
    for (int j = 0; j < K; j++) begin
      out_d[j] = IDLE_BEAT;
      if (route_valid_q[j]) begin
        out_d[j] = in_q[route_input_q[j]];
        input_routed[route_input_q[j]] = 1'b1;
        // Clear the side of beats 1 and 2 so that a side error is counted at this input only and not
        // again at the OM.
        if (middle_beat && in_q[route_input_q[j]].kind == LINK_CELL) begin
          out_d[j].side = '0;
        end
        if (in_beat == LAST_BEAT && check_fail[route_input_q[j]]
            && in_q[route_input_q[j]].kind == LINK_CELL) begin
          out_d[j].side[31:0] = in_q[route_input_q[j]].side[31:0] ^ CRC_INVERT;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < K; j++) begin
        out_q[j] <= IDLE_BEAT;
      end
    end else begin
      out_q <= out_d;
    end
  end

  assign out_o = out_q;

  // ---------------------------------------------------------------- EVENTS
  logic [COUNTERS-1:0][INC_W-1:0] increment;
  logic [K-1:0] forwarded;
  logic [K-1:0] dropped_parity;
  logic [K-1:0] dropped_collision;
  logic [K-1:0] dropped_no_setup;
  logic [K-1:0] failed;
  logic in_service;

  assign in_service = mask_i.cm[cm_index_i];

  always_comb begin
    for (int i = 0; i < K; i++) begin
      forwarded[i]         = starts_cell[i] && input_routed[i];
      dropped_parity[i]    = starts_cell[i] && parity_drop_q[i];
      dropped_collision[i] = starts_cell[i] && !parity_drop_q[i] && collided_q[i];
      dropped_no_setup[i]  = starts_cell[i] && !parity_drop_q[i] && !has_setup_q[i];
      failed[i]            = in_beat == LAST_BEAT && check_fail[i] && input_routed[i];
    end
    increment = '0;
    increment[CNT_FORWARDED] = INC_W'($countones(forwarded));
    increment[CNT_PARITY] = INC_W'($countones(dropped_parity));
    increment[CNT_COLLISION] = INC_W'($countones(dropped_collision));
    increment[CNT_NO_SETUP] = INC_W'($countones(dropped_no_setup));
    increment[CNT_CHECK] = INC_W'($countones(failed));
    increment[CNT_MASKED] = in_service ? '0 : INC_W'($countones(forwarded));
    // Setups hold for the whole slot, so a bad one is counted in phase 0 only.
    increment[CNT_SETUP_ERRORS] = phase_i == 2'd0 ? INC_W'($countones(setup_bad_parity)) : '0;
    for (int i = 0; i < K; i++) begin
      increment[LINK_COUNTERS+i] = INC_W'(link_error[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o <= {phase_i == 2'd0 && setup_bad_parity != '0, failed, link_error};
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  logic [COUNTERS-1:0][31:0] counter_q;
  logic [COUNTERS-1:0] counter_clear;
  logic [7:0] offset;
  logic counter_hit;
  int unsigned counter_index;
  logic status_hit;
  logic [31:0] status_data;

  logic unused_inputs;

  assign offset = reg_req_i.addr[7:0];
  // Any write clears a counter, so the write data is not used.
  assign unused_inputs = ^{reg_req_i.wdata, mask_i.direct, mask_i.om, mask_i.cm};

  always_comb begin
    counter_hit   = 1'b0;
    counter_index = 0;
    if (reg_req_i.addr[15:8] == '0 && offset[1:0] == '0) begin
      if (offset < STATUS_OFFSET) begin
        counter_hit   = 1'b1;
        counter_index = 32'(offset[7:2]);
      end else if (offset == SETUP_ERRORS_OFFSET) begin
        counter_hit   = 1'b1;
        counter_index = CNT_SETUP_ERRORS;
      end else if (offset >= LINK_OFFSET && 32'(offset - LINK_OFFSET) < 4 * K) begin
        counter_hit   = 1'b1;
        counter_index = LINK_COUNTERS + 32'(offset[7:2] - LINK_OFFSET[7:2]);
      end
    end
  end

  assign status_hit  = reg_req_i.addr[15:8] == '0 && offset == STATUS_OFFSET;
  assign status_data = 32'(in_service);

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .STEP_W(INC_W)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(counter_clear[c]),
        .step_i (increment[c]),
        .value_o(counter_q[c])
    );
  end

  rsf_reg_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (COUNTERS)
  ) u_reg_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .counter_hit_i  (counter_hit),
      .counter_index_i(counter_index),
      .counter_value_i(counter_q),
      .status_hit_i   (status_hit),
      .status_data_i  (status_data),
      .counter_clear_o(counter_clear),
      .reg_rsp_o      (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // One input per output and one output per input.
  for (genvar j = 0; j < K; j++) begin : g_route_checks
    for (genvar h = j + 1; h < K; h++) begin : g_pair
      a_input_used_once :
      assert property (route_valid_q[j] && route_valid_q[h]
          |-> route_input_q[j] != route_input_q[h]);
    end
  end

  // A cell that leaves always had a single valid setup for that output.
  for (genvar j = 0; j < K; j++) begin : g_out_checks
    a_route_has_setup :
    assert property (route_valid_q[j] |-> has_setup_q[route_input_q[j]]
        && setup_om_q[route_input_q[j]] == MOD_W'(j));
    a_idle_without_route :
    assert property (!$past(route_valid_q[j]) |-> out_q[j] == IDLE_BEAT);
    a_cell_only_on_route :
    assert property (out_q[j].kind == LINK_CELL |-> $past(route_valid_q[j]));
    a_middle_side_zero :
    assert property ($past(middle_beat) && out_q[j].kind == LINK_CELL |-> out_q[j].side == '0);
  end

  a_no_drop_and_route :
  assert property ((forwarded & (dropped_parity | dropped_collision | dropped_no_setup)) == '0);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
