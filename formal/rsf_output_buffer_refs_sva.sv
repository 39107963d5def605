// Reference count checks shared by the formal proof and the output buffer testbench.
module rsf_output_buffer_refs_sva #(
    parameter  int unsigned ROWS       = 8,
    parameter  int unsigned PORTS      = 4,
    parameter  int unsigned REF_W      = 4,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  write_i,
    input logic [ROW_ADDR_W-1:0] write_row_i,
    input logic [     REF_W-1:0] copies_i,
    input logic                  read_i,
    input logic [ROW_ADDR_W-1:0] read_row_i,
    input logic                  last_i
);

  // ---------------------------------------------------------------- COPIES LEFT PER ROW
  logic [ROWS-1:0][REF_W-1:0] left_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      left_q <= '0;
    end else begin
      if (read_i) left_q[read_row_i] <= left_q[read_row_i] - 1'b1;
      if (write_i) left_q[write_row_i] <= copies_i;
    end
  end

  // A row is written only with nothing left, gets one to PORTS copies, and each read takes one.
  a_write_empty_row :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_i || left_q[write_row_i] == '0);

  a_copies_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !write_i || copies_i != '0 && 32'(copies_i) <= PORTS);

  a_read_has_copy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_i || left_q[read_row_i] != '0);

  // The row is freed by the read of its last copy, and by no other read.
  a_last_copy_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      last_i == (read_i && left_q[read_row_i] == REF_W'(1)));

endmodule

bind rsf_output_buffer_refs rsf_output_buffer_refs_sva #(
    .ROWS (ROWS),
    .PORTS(CFG.ports_per_module),
    .REF_W(REF_W)
) u_refs_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .write_i    (write_i),
    .write_row_i(write_row_i),
    .copies_i   (copies_i),
    .read_i     (read_i),
    .read_row_i (read_row_i),
    .last_i     (last_o)
);
