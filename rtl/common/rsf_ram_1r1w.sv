// Two-port RAM wrapper with one read and one write port, flops below 4,096 bits.
module rsf_ram_1r1w #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // rdata_o is defined only in the cycle after re_i. A read of the address written in the same
  // cycle returns the old word in the flop model and is undefined on a macro.

`ifdef RSF_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef RSF_ASAP7_MACROS
    rsf_ram_1r1w_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .we_i   (we_i),
        .waddr_i(waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        memory_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= memory_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  // A reset that is low from time 0 has no falling edge, so flops on it keep their power-up
  // values until the first rising edge loads the reset. The wrapper has no reset of its own,
  // so its checks skip that first edge, where its inputs are not yet driven from reset state.
  bit checks_on;

  initial checks_on = 1'b0;

  always @(posedge clk_i) begin
    checks_on <= 1'b1;
  end

  a_write_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) we_i |-> 32'(waddr_i) < DEPTH);
  a_read_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) re_i |-> 32'(raddr_i) < DEPTH);
`endif

endmodule
