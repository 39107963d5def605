// Pending RAM error-injection requests of one buffer, each held until the write it lands on.
module rsf_ram_inject
  import rsf_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  rsf_ram_inject_t             ram_inject_i,
    input  logic                        row_taken_i,    // a cell row is written this cycle
    input  logic                        entry_taken_i,  // a queue entry is linked this cycle
    output logic            [ROW_W-1:0] row_flip_o,     // for bank 0 of the row taken
    output logic                        pointer_flip_o  // for the parity of the entry taken
);

  localparam logic [ROW_W-1:0] FLIP_SINGLE = ROW_W'(1);
  localparam logic [ROW_W-1:0] FLIP_DOUBLE = ROW_W'(3);

  logic single_q;
  logic double_q;
  logic pointer_q;

  // ---------------------------------------------------------------- PENDING REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q  <= 1'b0;
      double_q  <= 1'b0;
      pointer_q <= 1'b0;
    end else begin
      if (ram_inject_i.row_double) begin
        double_q <= 1'b1;
      end else if (row_taken_i) begin
        double_q <= 1'b0;
      end
      // A double taken by the same write leaves the single for the next one.
      if (ram_inject_i.row_single) begin
        single_q <= 1'b1;
      end else if (row_taken_i && !double_q) begin
        single_q <= 1'b0;
      end
      if (ram_inject_i.pointer) begin
        pointer_q <= 1'b1;
      end else if (entry_taken_i) begin
        pointer_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- FLIPS
  assign row_flip_o     = double_q ? FLIP_DOUBLE : single_q ? FLIP_SINGLE : '0;
  assign pointer_flip_o = pointer_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pointer_taken :
  assert property (entry_taken_i && !ram_inject_i.pointer |=> !pointer_q);
  a_double_taken :
  assert property (row_taken_i && !ram_inject_i.row_double |=> !double_q);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
