// APB4 target for register area 8, the windows of the segmenters and reassembly units.
module rsf_pkt_reg_area
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned P         = num_ports(CFG)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            psel_i,          // an access to area 8
    input  logic            pwrite_i,
    input  logic     [23:0] paddr_i,
    input  logic     [31:0] pwdata_i,
    output logic     [31:0] prdata_o,
    output logic            pready_o,
    output logic            pslverr_o,
    output reg_req_t        seg_req_o  [P],
    input  reg_rsp_t        seg_rsp_i  [P],
    output reg_req_t        reasm_req_o[P],
    input  reg_rsp_t        reasm_rsp_i[P]
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned PORT_IW = $clog2(P);
  localparam int unsigned RESPONSE_LIMIT = 4;  // a unit answers one cycle after its request
  localparam int unsigned WAIT_W = $clog2(RESPONSE_LIMIT + 1);
  localparam logic [3:0] UNIT_SEGMENTER = 4'd0;
  localparam logic [3:0] UNIT_REASSEMBLY = 4'd1;

  typedef enum logic [1:0] {
    StIdle,
    StWait,
    StRespond
  } state_e;

  // ---------------------------------------------------------------- DECODE
  logic [3:0] module_index;
  logic [3:0] unit;
  logic [2:0] local_port;
  logic mapped;
  logic unused_area;

  assign unused_area = ^paddr_i[23:20];  // decoded by the top
  assign module_index = paddr_i[19:16];
  assign unit = paddr_i[15:12];
  assign local_port = paddr_i[10:8];
  assign mapped = 32'(module_index) < K && (unit == UNIT_SEGMENTER || unit == UNIT_REASSEMBLY)
      && !paddr_i[11] && 32'(local_port) < N && paddr_i[1:0] == 2'b00;

  // ---------------------------------------------------------------- TRANSFER
  state_e state_q;
  logic req_write_q;
  logic reasm_q;  // the access is for a reassembly unit
  logic [PORT_IW-1:0] port_q;
  logic [WAIT_W-1:0] wait_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;
  logic start;
  logic [PORT_IW-1:0] target;
  reg_rsp_t unit_rsp;

  assign start = (state_q == StIdle) && psel_i;
  assign target = PORT_IW'(32'(module_index) * N + 32'(local_port));
  assign unit_rsp = reasm_q ? reasm_rsp_i[port_q] : seg_rsp_i[port_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q     <= StIdle;
      req_write_q <= 1'b0;
      reasm_q     <= 1'b0;
      port_q      <= '0;
      wait_q      <= '0;
      pready_q    <= 1'b0;
      pslverr_q   <= 1'b0;
      prdata_q    <= '0;
    end else begin
      pready_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (psel_i) begin
            req_write_q <= pwrite_i;
            reasm_q     <= unit == UNIT_REASSEMBLY;
            port_q      <= target;
            wait_q      <= '0;
            if (mapped) begin
              state_q <= StWait;
            end else begin
              state_q   <= StRespond;
              pready_q  <= 1'b1;
              pslverr_q <= 1'b1;
              prdata_q  <= '0;
            end
          end
        end
        StWait: begin
          wait_q <= wait_q + 1'b1;
          if (wait_q != '0 && unit_rsp.ready) begin
            state_q   <= StRespond;
            pready_q  <= 1'b1;
            pslverr_q <= unit_rsp.error;
            prdata_q  <= (req_write_q || unit_rsp.error) ? '0 : unit_rsp.rdata;
          end else if (32'(wait_q) == RESPONSE_LIMIT) begin
            state_q   <= StRespond;
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            prdata_q  <= '0;
          end
        end
        default: state_q <= StIdle;
      endcase
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && pslverr_q;
  assign prdata_o  = prdata_q;

  // ---------------------------------------------------------------- UNIT REQUESTS
  // Every unit has its own valid flop and every module its own copy of the request fields, so that
  // no flop drives more than the units of one module and the requests fit the output budget.
  logic [P-1:0] seg_valid_q;
  logic [P-1:0] reasm_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seg_valid_q   <= '0;
      reasm_valid_q <= '0;
    end else begin
      seg_valid_q   <= '0;
      reasm_valid_q <= '0;
      if (start && mapped) begin
        seg_valid_q[target]   <= unit == UNIT_SEGMENTER;
        reasm_valid_q[target] <= unit == UNIT_REASSEMBLY;
      end
    end
  end

  for (genvar m = 0; m < K; m++) begin : g_module
    logic write_q;
    logic [7:0] addr_q;
    logic [31:0] wdata_q;

    // Synthesis merges identical flops, so the copies are marked to be kept.
    (* keep *)
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        write_q <= 1'b0;
        addr_q  <= '0;
        wdata_q <= '0;
      end else if (start) begin
        write_q <= pwrite_i;
        addr_q  <= paddr_i[7:0];
        wdata_q <= pwdata_i;
      end
    end

    for (genvar l = 0; l < N; l++) begin : g_port
      always_comb begin
        seg_req_o[m*N+l] = '0;
        seg_req_o[m*N+l].write = write_q;
        seg_req_o[m*N+l].addr = {8'b0, addr_q};
        seg_req_o[m*N+l].wdata = wdata_q;
        reasm_req_o[m*N+l] = seg_req_o[m*N+l];
        seg_req_o[m*N+l].valid = seg_valid_q[m*N+l];
        reasm_req_o[m*N+l].valid = reasm_valid_q[m*N+l];
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_response :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |=> !pready_o);
  a_one_unit_asked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({seg_valid_q, reasm_valid_q}));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
