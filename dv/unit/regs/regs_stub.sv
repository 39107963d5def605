// Register-bus stand-in for a unit, with a settable answer delay.
module regs_stub
  import rsf_pkg::*;
#(
    parameter logic [15:0] ID = 16'h0
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  int                  latency_i,     // cycles from valid to ready, 0 never
    input  rsf_reg_req_t        req_i,
    output rsf_reg_rsp_t        rsp_o,
    output int                  writes_o,
    output logic         [31:0] last_wdata_o,
    output logic         [15:0] last_addr_o
);

  localparam int unsigned WORDS = 16;
  localparam logic [7:0] ERROR_PAGE = 8'hFF;

  logic [31:0] store[WORDS];
  rsf_reg_req_t pending;
  int countdown;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int word = 0; word < WORDS; word++) begin
        store[word] <= {ID, 16'(word)};
      end
      rsp_o <= '0;
      countdown <= 0;
      pending <= '0;
      writes_o <= 0;
      last_wdata_o <= '0;
      last_addr_o <= '0;
    end else begin
      rsp_o <= '0;
      if (req_i.valid) begin
        pending   <= req_i;
        countdown <= (latency_i > 1) ? latency_i - 1 : 0;
        if (latency_i == 1) begin
          rsp_o.ready <= 1'b1;
          rsp_o.error <= req_i.addr[15:8] == ERROR_PAGE;
          rsp_o.rdata <= req_i.write ? '0 : store[req_i.addr[5:2]];
        end
        if (req_i.write && req_i.addr[15:8] != ERROR_PAGE) begin
          store[req_i.addr[5:2]] <= req_i.wdata;
          writes_o <= writes_o + 1;
          last_wdata_o <= req_i.wdata;
          last_addr_o <= req_i.addr;
        end
      end else if (countdown == 1) begin
        countdown   <= 0;
        rsp_o.ready <= 1'b1;
        rsp_o.error <= pending.addr[15:8] == ERROR_PAGE;
        rsp_o.rdata <= pending.write ? '0 : store[pending.addr[5:2]];
      end else if (countdown > 1) begin
        countdown <= countdown - 1;
      end
    end
  end

endmodule
