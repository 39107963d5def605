// Reference counts of the rows of one bank group, one copy per port queue that holds the row.
module rsf_output_buffer_refs
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    localparam int unsigned ROWS       = CFG.ob_cells / CFG.ports_per_module,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned REF_W      = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  write_i,      // write start, the row gets its copies
    input  logic [ROW_ADDR_W-1:0] write_row_i,
    input  logic [     REF_W-1:0] copies_i,
    input  logic                  next_read_i,  // a read starts in the next cycle
    input  logic [ROW_ADDR_W-1:0] next_row_i,
    input  logic                  read_i,       // read start of that row
    input  logic [ROW_ADDR_W-1:0] read_row_i,
    output logic                  last_o        // this read takes the last copy
);

  // The count is read one cycle ahead of its read start and written back decremented at the
  // start. A group has one start a cycle, so the RAM sees at most one write a cycle. When the
  // row was written in the cycle of the look-ahead, the written word is forwarded.

  // ---------------------------------------------------------------- COUNT RAM
  logic we;
  logic [ROW_ADDR_W-1:0] waddr;
  logic [REF_W-1:0] wdata;
  logic [REF_W-1:0] rdata;
  logic forward_q;
  logic [REF_W-1:0] forward_data_q;
  logic [REF_W-1:0] count;

  rsf_ram_1r1w #(
      .WIDTH(REF_W),
      .DEPTH(ROWS)
  ) u_counts (
      .clk_i  (clk_i),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (next_read_i),
      .raddr_i(next_row_i),
      .rdata_o(rdata)
  );

  assign count  = forward_q ? forward_data_q : rdata;
  assign last_o = read_i && count == REF_W'(1);

  always_comb begin
    we    = write_i || read_i;
    waddr = read_i ? read_row_i : write_row_i;
    wdata = read_i ? count - 1'b1 : copies_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= we && next_read_i && waddr == next_row_i;
    end
  end

  always_ff @(posedge clk_i) begin
    forward_data_q <= wdata;
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Shadow of the rows in use, for the checks only
  logic [ROWS-1:0] in_use_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_use_q <= '0;
    end else begin
      if (write_i) in_use_q[write_row_i] <= 1'b1;
      if (last_o) in_use_q[read_row_i] <= 1'b0;
    end
  end

  a_one_start :
  assert property (!(write_i && read_i));
  a_copies_range :
  assert property (write_i |-> copies_i != '0 && 32'(copies_i) <= CFG.ports_per_module);
  a_look_ahead :
  assert property (next_read_i |=> read_i && read_row_i == $past(next_row_i));
  a_read_announced :
  assert property (read_i |-> $past(next_read_i));
  a_count_positive :
  assert property (read_i |-> count != '0 && 32'(count) <= CFG.ports_per_module);
  a_write_free_row :
  assert property (write_i |-> !in_use_q[write_row_i]);
  a_read_row_in_use :
  assert property (read_i |-> in_use_q[read_row_i]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
