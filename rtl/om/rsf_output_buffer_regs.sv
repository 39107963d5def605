// Output-buffer counters and status words on the register bus.
module rsf_output_buffer_regs
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG             = RSF_CFG_FULL,
    parameter  type         reg_req_t       = rsf_reg_req_t,
    parameter  type         reg_rsp_t       = rsf_reg_rsp_t,
    parameter  int unsigned INC_W           = 20,
    parameter  int unsigned FIRST_COUNTERS  = 6,                       // offsets 0x00 to 0x14
    parameter  int unsigned GLOBAL_COUNTERS = 11,                      // then from 0x2C
    localparam int unsigned L               = CFG.modules + CFG.cms,
    localparam int unsigned COUNTERS        = GLOBAL_COUNTERS + 2 * L
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic     [COUNTERS-1:0][INC_W-1:0] increment_i,  // global, CRC by link, link errors
    input  logic     [        31:0]            free_rows_i,
    input  logic     [        31:0]            queued_i,
    input  logic     [        31:0]            xoff_i,
    input  logic     [        31:0]            accounted_i,
    input  logic     [        31:0]            transmit_i,
    input  reg_req_t                           reg_req_i,
    output reg_rsp_t                           reg_rsp_o
);

  localparam int unsigned CRC_BASE = GLOBAL_COUNTERS;
  localparam int unsigned LINK_BASE = GLOBAL_COUNTERS + L;
  localparam logic [7:0] FREE_OFFSET = 8'h18;
  localparam logic [7:0] QUEUED_OFFSET = 8'h1C;
  localparam logic [7:0] XOFF_OFFSET = 8'h20;
  localparam logic [7:0] ACCOUNTED_OFFSET = 8'h24;
  localparam logic [7:0] TX_OFFSET = 8'h28;
  localparam logic [7:0] MCAST_OFFSET = 8'h2C;
  localparam logic [7:0] CRC_OFFSET = 8'h40;
  localparam logic [7:0] LINK_OFFSET = 8'h80;

  // ---------------------------------------------------------------- DECODE
  logic [COUNTERS-1:0][31:0] counter_q;
  logic [COUNTERS-1:0] counter_clear;
  logic [7:0] offset;
  logic in_window;
  logic counter_hit;
  int unsigned counter_index;
  logic status_hit;
  logic [31:0] status_data;
  logic unused_write_data;

  assign offset = reg_req_i.addr[7:0];
  assign in_window = reg_req_i.addr[15:8] == '0 && offset[1:0] == '0;
  // Any write clears a counter, so the write data is not used.
  assign unused_write_data = ^reg_req_i.wdata;

  always_comb begin
    counter_hit   = 1'b0;
    counter_index = 0;
    if (in_window) begin
      if (offset < FREE_OFFSET) begin
        counter_hit   = 1'b1;
        counter_index = 32'(offset[7:2]);
      end else if (offset >= MCAST_OFFSET && offset < CRC_OFFSET) begin
        counter_hit   = 1'b1;
        counter_index = FIRST_COUNTERS + 32'(offset[7:2] - MCAST_OFFSET[7:2]);
      end else if (offset >= CRC_OFFSET && 32'(offset - CRC_OFFSET) < 4 * L) begin
        counter_hit   = 1'b1;
        counter_index = CRC_BASE + 32'(offset[7:2] - CRC_OFFSET[7:2]);
      end else if (offset >= LINK_OFFSET && 32'(offset - LINK_OFFSET) < 4 * L) begin
        counter_hit   = 1'b1;
        counter_index = LINK_BASE + 32'(offset[7:2] - LINK_OFFSET[7:2]);
      end
    end
    status_hit  = in_window;
    status_data = '0;
    unique case (offset)
      FREE_OFFSET: status_data = free_rows_i;
      QUEUED_OFFSET: status_data = queued_i;
      XOFF_OFFSET: status_data = xoff_i;
      ACCOUNTED_OFFSET: status_data = accounted_i;
      TX_OFFSET: status_data = transmit_i;
      default: status_hit = 1'b0;
    endcase
  end

  // ---------------------------------------------------------------- COUNTERS
  for (genvar c = 0; c < COUNTERS; c++) begin : g_counter
    rsf_counter #(
        .STEP_W(INC_W)
    ) u_counter (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(counter_clear[c]),
        .step_i (increment_i[c]),
        .value_o(counter_q[c])
    );
  end

  // ---------------------------------------------------------------- RESPONSE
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

endmodule
