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
  logic [G-1:0] target;
  logic taken;
  logic [ROW_W-1:0] row_flip;
  logic pointer_flip;

  // ---------------------------------------------------------------- PENDING REQUESTS
  rsf_ram_inject u_pending (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ram_inject_i  (ram_inject_i),
      .row_taken_i   (taken),
      .entry_taken_i (taken),
      .row_flip_o    (row_flip),
      .pointer_flip_o(pointer_flip)
  );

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
        row_flip_o[g] = row_flip;
      end
      port_found = 1'b0;
      for (int p = 0; p < N; p++) begin
        if (target[g] && pointer_flip && write_ports_i[g][p] && !port_found) begin
          append_flip_o[p][write_cls_i[g]][g] = 1'b1;
          port_found = 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_flip_on_write :
  assert property (append_flip_o != '0 |-> taken && pointer_flip);
  a_one_row_flip :
  assert property ($onehot0(target) && (taken == (write_start_i != '0)));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
