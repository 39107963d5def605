// Control network: one register per hop between the input and output arbiters.
module rsf_control_network
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type inject_t = rsf_msg_inject_t,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,
    input rsf_req_msg_t im_req_i[CFG.modules][LANES][CFG.modules],
    output rsf_req_msg_t om_req_o[CFG.modules][LANES][CFG.modules],
    input rsf_ack_msg_t om_gnt_i[CFG.modules][LANES][CFG.modules],
    output rsf_ack_msg_t im_gnt_o[CFG.modules][LANES][CFG.modules],
    input rsf_ack_msg_t im_acc_i[CFG.modules][LANES][CFG.modules],
    output rsf_ack_msg_t om_acc_o[CFG.modules][LANES][CFG.modules],
    input rsf_ack_msg_t om_cnf_i[CFG.modules][LANES][CFG.modules],
    output rsf_ack_msg_t im_cnf_o[CFG.modules][LANES][CFG.modules],
    input logic [NUM_CLASSES-1:0] om_xoff_i[CFG.modules],
    output rsf_xoff_msg_t im_xoff_o[CFG.modules][CFG.modules],
    input inject_t inject_i,
    // verilator lint_off UNUSEDSIGNAL
    // A write of any value clears a counter, and the upper address bits are decoded outside.
    input reg_req_t reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t reg_rsp_o
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned PTR_W = $clog2(K);
  localparam int unsigned KINDS = 5;
  localparam int unsigned REMAINING_W = 16;

  // Message kinds as inject_i.kind encodes them. Zero injects nothing.
  localparam logic [2:0] KIND_REQ = 3'd1;
  localparam logic [2:0] KIND_GNT = 3'd2;
  localparam logic [2:0] KIND_ACC = 3'd3;
  localparam logic [2:0] KIND_CNF = 3'd4;
  localparam logic [2:0] KIND_XOFF = 3'd5;

  // ---------------------------------------------------------------- INJECTION TARGET
  logic [2:0] target_kind;
  logic target_lane;
  logic [MOD_W-1:0] target_im;
  logic [MOD_W-1:0] target_om;
  logic [REMAINING_W-1:0] remaining;
  logic armed;
  logic hit;
  logic [KINDS-1:0] kind_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_kind <= '0;
      target_lane <= 1'b0;
      target_im   <= '0;
      target_om   <= '0;
      remaining   <= '0;
    end else if (inject_i.load) begin
      target_kind <= inject_i.kind;
      target_lane <= inject_i.lane;
      target_im   <= inject_i.im;
      target_om   <= inject_i.om;
      remaining   <= inject_i.count;
    end else if (hit) begin
      remaining <= remaining - 1'b1;
    end
  end

  assign armed = remaining != '0 && 32'(target_im) < K && 32'(target_om) < K;

  // A request, grant, accept or confirm is hit only when it carries a valid
  // message. xoff has no valid bit and is hit once per cycle.
  always_comb begin
    kind_hit = '0;
    if (armed) begin
      unique case (target_kind)
        KIND_REQ:
        kind_hit[0] = im_req_i[target_im[PTR_W-1:0]][target_lane][target_om[PTR_W-1:0]].valid;
        KIND_GNT:
        kind_hit[1] = om_gnt_i[target_om[PTR_W-1:0]][target_lane][target_im[PTR_W-1:0]].valid;
        KIND_ACC:
        kind_hit[2] = im_acc_i[target_im[PTR_W-1:0]][target_lane][target_om[PTR_W-1:0]].valid;
        KIND_CNF:
        kind_hit[3] = om_cnf_i[target_om[PTR_W-1:0]][target_lane][target_im[PTR_W-1:0]].valid;
        KIND_XOFF: kind_hit[4] = 1'b1;
        default: kind_hit = '0;
      endcase
    end
  end

  assign hit = kind_hit != '0;

  // ---------------------------------------------------------------- HOPS
  for (genvar i = 0; i < K; i++) begin : g_im
    for (genvar j = 0; j < K; j++) begin : g_om
      logic pair_hit;
      logic flip_xoff;

      assign pair_hit  = target_im == MOD_W'(i) && target_om == MOD_W'(j);
      assign flip_xoff = kind_hit[4] && pair_hit;

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        logic flip_req;
        logic flip_gnt;
        logic flip_acc;
        logic flip_cnf;

        assign flip_req = kind_hit[0] && pair_hit && target_lane == l[0];
        assign flip_gnt = kind_hit[1] && pair_hit && target_lane == l[0];
        assign flip_acc = kind_hit[2] && pair_hit && target_lane == l[0];
        assign flip_cnf = kind_hit[3] && pair_hit && target_lane == l[0];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            om_req_o[j][l][i] <= '0;
            im_gnt_o[i][l][j] <= '0;
            om_acc_o[j][l][i] <= '0;
            im_cnf_o[i][l][j] <= '0;
          end else begin
            om_req_o[j][l][i] <= im_req_i[i][l][j];
            om_req_o[j][l][i].parity <= im_req_i[i][l][j].parity ^ flip_req;
            im_gnt_o[i][l][j] <= om_gnt_i[j][l][i];
            im_gnt_o[i][l][j].parity <= om_gnt_i[j][l][i].parity ^ flip_gnt;
            om_acc_o[j][l][i] <= im_acc_i[i][l][j];
            om_acc_o[j][l][i].parity <= im_acc_i[i][l][j].parity ^ flip_acc;
            im_cnf_o[i][l][j] <= om_cnf_i[j][l][i];
            im_cnf_o[i][l][j].parity <= om_cnf_i[j][l][i].parity ^ flip_cnf;
          end
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          im_xoff_o[i][j] <= '0;
        end else begin
          im_xoff_o[i][j].xoff   <= om_xoff_i[j];
          im_xoff_o[i][j].parity <= ^om_xoff_i[j] ^ flip_xoff;
        end
      end
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  localparam logic [11:0] REG_INJECT_REMAINING = 12'h014;

  logic [11:0] reg_offset;
  logic counter_hit;
  logic [KINDS-1:0] kind_hit_q;
  logic [KINDS-1:0] counter_clear;
  logic [KINDS-1:0][31:0] injected;

  assign reg_offset  = reg_req_i.addr[11:0];
  assign counter_hit = reg_offset < 12'(4 * KINDS) && reg_offset[1:0] == 2'b00;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_hit_q <= '0;
    end else begin
      kind_hit_q <= kind_hit;
    end
  end

  for (genvar n = 0; n < KINDS; n++) begin : g_injected
    rsf_counter #(
        .STEP_W(1)
    ) u_injected (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(counter_clear[n]),
        .step_i (kind_hit_q[n]),
        .value_o(injected[n])
    );
  end

  rsf_reg_window #(
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t),
      .COUNTERS (KINDS)
  ) u_reg_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reg_req_i      (reg_req_i),
      .counter_hit_i  (counter_hit),
      .counter_index_i(32'(reg_offset[4:2])),
      .counter_value_i(injected),
      .status_hit_i   (reg_offset == REG_INJECT_REMAINING),
      .status_data_i  (32'(remaining)),
      .counter_clear_o(counter_clear),
      .reg_rsp_o      (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni on the clock, which is what Verilator reports as a mixed use.
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_one_injection :
  assert property ($onehot0(kind_hit));

  a_injection_counted :
  assert property (hit && !inject_i.load |=> remaining == $past(remaining) - 1'b1);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
