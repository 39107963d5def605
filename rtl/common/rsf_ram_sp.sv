// Single-port RAM wrapper, flops in simulation and below 4,096 bits, ASAP7 macros above.
module rsf_ram_sp #(
    parameter  int unsigned WIDTH  = 32,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // rdata_o is defined only in the cycle after a read (req_i without we_i). After a write the
  // flop model shows the old word and a macro may show anything, so no user may depend on it.

`ifdef RSF_ASAP7_MACROS
  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_MACROS = WIDTH * DEPTH > FLOP_LIMIT_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (USE_MACROS) begin : g_macros
`ifdef RSF_ASAP7_MACROS
    rsf_ram_sp_asap7 #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH)
    ) u_tiles (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    logic [WIDTH-1:0] memory_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (req_i) begin
        if (we_i) begin
          memory_q[addr_i] <= wdata_i;
        end
        rdata_q <= memory_q[addr_i];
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

  a_address_range :
  assert property (@(posedge clk_i) disable iff (!checks_on) req_i |-> 32'(addr_i) < DEPTH);
`endif

endmodule
