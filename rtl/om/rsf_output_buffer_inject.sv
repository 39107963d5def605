// RAM error injection of the output buffer, applied to the next cell written.
module rsf_output_buffer_inject
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG = RSF_CFG_FULL,
    localparam int unsigned N   = CFG.ports_per_module,
    localparam int unsigned G   = CFG.ports_per_module
) (
    input logic clk_i,
    input logic rst_ni,
    input rsf_ram_inject_t ram_inject_i,
    input logic [G-1:0] write_start_i,
    input logic [G-1:0][N-1:0] write_ports_i,
    input logic [G-1:0] write_cls_i,
    output logic [G-1:0][ROW_W-1:0] row_flip_o,  // bank 0 word of each group
    output logic [N-1:0][NUM_CLASSES-1:0][G-1:0] append_flip_o  // [port][class][group]
);

  // Each request waits for the next write start. A row error goes to bank 0 of the lowest
  // group that starts a write, and a pointer error to that cell's entry in its lowest port queue.
  localparam logic [ROW_W-1:0] FLIP_SINGLE = ROW_W'(1);
  localparam logic [ROW_W-1:0] FLIP_DOUBLE = ROW_W'(3);

  logic single_q;
  logic double_q;
  logic pointer_q;
  logic [G-1:0] target;
  logic taken;

  // ---------------------------------------------------------------- TARGET
  always_comb begin
    logic found;
    found  = 1'b0;
    target = '0;
    for (int g = 0; g < G; g++) begin
      if (write_start_i[g] && !found) begin
        target[g] = 1'b1;
        found = 1'b1;
      end
    end
    taken = found;
    append_flip_o = '0;
    for (int g = 0; g < G; g++) begin
      logic port_found;
      row_flip_o[g] = '0;
      if (target[g]) begin
        row_flip_o[g] = double_q ? FLIP_DOUBLE : single_q ? FLIP_SINGLE : '0;
      end
      port_found = 1'b0;
      for (int p = 0; p < N; p++) begin
        if (target[g] && pointer_q && write_ports_i[g][p] && !port_found) begin
          append_flip_o[p][write_cls_i[g]][g] = 1'b1;
          port_found = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- PENDING REQUESTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q  <= 1'b0;
      double_q  <= 1'b0;
      pointer_q <= 1'b0;
    end else begin
      if (ram_inject_i.row_double) begin
        double_q <= 1'b1;
      end else if (taken) begin
        double_q <= 1'b0;
      end
      // A double taken in the same write leaves the single for the next one.
      if (ram_inject_i.row_single) begin
        single_q <= 1'b1;
      end else if (taken && !double_q) begin
        single_q <= 1'b0;
      end
      if (ram_inject_i.pointer) begin
        pointer_q <= 1'b1;
      end else if (taken) begin
        pointer_q <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pointer_taken :
  assert property (taken && !ram_inject_i.pointer |=> !pointer_q);
  a_flip_on_write :
  assert property (append_flip_o != '0 |-> taken && pointer_q);
  a_one_row_flip :
  assert property ($onehot0(target) && (taken == (write_start_i != '0)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
