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
  logic read_error;
  logic [31:0] read_data;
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
    counter_clear = '0;
    if (reg_req_i.valid && reg_req_i.write && counter_hit) begin
      counter_clear[counter_index] = 1'b1;
    end
    read_error = 1'b0;
    read_data  = '0;
    if (counter_hit) begin
      read_data = counter_q[counter_index];
    end else if (in_window && offset == FREE_OFFSET) begin
      read_data = free_rows_i;
    end else if (in_window && offset == QUEUED_OFFSET) begin
      read_data = queued_i;
    end else if (in_window && offset == XOFF_OFFSET) begin
      read_data = xoff_i;
    end else if (in_window && offset == ACCOUNTED_OFFSET) begin
      read_data = accounted_i;
    end else if (in_window && offset == TX_OFFSET) begin
      read_data = transmit_i;
    end else begin
      read_error = 1'b1;
    end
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && read_error;
      reg_rsp_o.rdata <= (reg_req_i.valid && !reg_req_i.write) ? read_data : '0;
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_response_timing :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_req_i.valid |=> reg_rsp_o.ready);
  a_one_clear :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(counter_clear));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
