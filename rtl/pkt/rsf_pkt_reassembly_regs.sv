// Reassembly counters, settings and register response of one egress packet port.
module rsf_pkt_reassembly_regs
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    parameter int unsigned COUNTERS = 10,
    parameter int unsigned TIME_W = 16,
    parameter int unsigned PARTIAL_W = 12
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic     [ COUNTERS-1:0][1:0] step_i,
    input  logic     [    SEQ_W-1:0]      lost_i,
    input  logic                          reordered_i,
    input  logic                          stalled_i,
    input  logic     [PARTIAL_W-1:0]      partial_i,
    output logic     [   TIME_W-1:0]      timeout_o,
    output logic     [PARTIAL_W-1:0]      partial_max_o,
    // A counter is cleared by a write of any value.
    // verilator lint_off UNUSEDSIGNAL
    input  reg_req_t                      reg_req_i,
    // verilator lint_on UNUSEDSIGNAL
    output reg_rsp_t                      reg_rsp_o
);

  localparam int unsigned COUNTER_W = 32;
  localparam logic [TIME_W-1:0] TIMEOUT_RESET = TIME_W'(1024);
  localparam logic [PARTIAL_W-1:0] PARTIAL_MAX_RESET = PARTIAL_W'(pkt_partial_max(CFG));
  localparam logic [7:0] STATUS_OFFSET = 8'h28;
  localparam logic [7:0] TIMEOUT_OFFSET = 8'h40;
  localparam logic [7:0] PARTIAL_MAX_OFFSET = 8'h44;
  localparam logic [7:0] LOST_OFFSET = 8'h30;
  localparam logic [7:0] REORDERED_OFFSET = 8'h34;

  logic [COUNTER_W-1:0] counter_value[COUNTERS];
  logic [COUNTER_W-1:0] lost_value;
  logic [COUNTER_W-1:0] reordered_value;
  logic clear;
  logic [7:0] offset;
  logic window;
  logic counter_hit;
  logic hit;
  logic [3:0] index;

  assign offset = reg_req_i.addr[7:0];
  assign window = (reg_req_i.addr[15:8] == '0) && (offset[1:0] == '0);
  assign index = offset[5:2];
  assign counter_hit = window && (offset < 8'(4 * COUNTERS));
  assign hit = counter_hit || (window && (offset == STATUS_OFFSET || offset == TIMEOUT_OFFSET
      || offset == PARTIAL_MAX_OFFSET || offset == LOST_OFFSET || offset == REORDERED_OFFSET));
  assign clear = reg_req_i.valid && reg_req_i.write && window;

  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .WIDTH (COUNTER_W),
        .STEP_W(2)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(clear && counter_hit && (32'(index) == c)),
        .step_i (step_i[c]),
        .value_o(counter_value[c])
    );
  end

  rsf_counter #(
      .WIDTH (COUNTER_W),
      .STEP_W(SEQ_W)
  ) u_lost (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear && (offset == LOST_OFFSET)),
      .step_i (lost_i),
      .value_o(lost_value)
  );

  rsf_counter #(
      .WIDTH(COUNTER_W)
  ) u_reordered (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(clear && (offset == REORDERED_OFFSET)),
      .step_i (reordered_i),
      .value_o(reordered_value)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
      timeout_o <= TIMEOUT_RESET;
      partial_max_o <= PARTIAL_MAX_RESET;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && !hit;
      reg_rsp_o.rdata <= '0;
      if (reg_req_i.valid && reg_req_i.write && window) begin
        if (offset == TIMEOUT_OFFSET) timeout_o <= reg_req_i.wdata[TIME_W-1:0];
        if (offset == PARTIAL_MAX_OFFSET) partial_max_o <= reg_req_i.wdata[PARTIAL_W-1:0];
      end
      if (reg_req_i.valid && !reg_req_i.write && hit) begin
        if (counter_hit) begin
          reg_rsp_o.rdata <= counter_value[index];
        end else if (offset == STATUS_OFFSET) begin
          reg_rsp_o.rdata <= {4'b0, partial_i, 15'b0, stalled_i};
        end else if (offset == TIMEOUT_OFFSET) begin
          reg_rsp_o.rdata <= 32'(timeout_o);
        end else if (offset == LOST_OFFSET) begin
          reg_rsp_o.rdata <= lost_value;
        end else if (offset == REORDERED_OFFSET) begin
          reg_rsp_o.rdata <= reordered_value;
        end else begin
          reg_rsp_o.rdata <= 32'(partial_max_o);
        end
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_answer_next_cycle :
  assert property (reg_req_i.valid |=> reg_rsp_o.ready);
  if (PARTIAL_W > 12) begin : g_status_width
    $error("rsf_pkt_reassembly_regs shows the partial count in 12 bits of STATUS");
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
