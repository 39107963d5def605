// Proof harness for the reference counts of one group, used as the output buffer uses them.
module rsf_output_buffer_refs_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS      = 4,
    parameter  int unsigned ROWS       = 8,
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS),
    localparam int unsigned REF_W      = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  write_i,
    input logic [ROW_ADDR_W-1:0] write_row_i,
    input logic [     REF_W-1:0] copies_i,
    input logic                  next_read_i,
    input logic [ROW_ADDR_W-1:0] next_row_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: 64,
      ob_cells: ROWS * PORTS
  };

  // ---------------------------------------------------------------- RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // ---------------------------------------------------------------- READ SCHEDULE
  // A read is announced one cycle ahead with its row, as the fixed read plan does.
  logic read_q;
  logic [ROW_ADDR_W-1:0] read_row_q;
  logic last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q     <= 1'b0;
      read_row_q <= '0;
    end else begin
      read_q     <= next_read_i;
      read_row_q <= next_row_i;
    end
  end

  rsf_output_buffer_refs #(
      .CFG(CFG)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .write_i    (write_i),
      .write_row_i(write_row_i),
      .copies_i   (copies_i),
      .next_read_i(next_read_i),
      .next_row_i (next_row_i),
      .read_i     (read_q),
      .read_row_i (read_row_q),
      .last_o     (last)
  );

  // ---------------------------------------------------------------- BUFFER BEHAVIOUR
  // One start per cycle. A write takes a row with no copies left and gives it one copy per
  // port. A read is planned only for a copy still owed after the read of this cycle.
  logic [ROWS-1:0][REF_W-1:0] left;
  logic [REF_W-1:0] after_read;

  assign left = u_dut.u_refs_sva.left_q;
  assign after_read = left[next_row_i] - REF_W'(read_q && read_row_q == next_row_i);

  always_comb begin
    if (rst_ni) begin
      assume (!(write_i && read_q));
      assume (!write_i || left[write_row_i] == '0 && !(read_q && read_row_q == write_row_i));
      assume (!write_i || copies_i != '0 && 32'(copies_i) <= PORTS);
      assume (!next_read_i || after_read != '0 && !(write_i && write_row_i == next_row_i));
    end
  end

  // ---------------------------------------------------------------- INDUCTION HELPERS
  // The stored count of a row in use is its copies left, and the word read ahead for the
  // coming read is the count it will see.
  logic [ROWS-1:0][REF_W-1:0] stored;
  logic [REF_W-1:0] seen;

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    assign stored[r] = u_dut.u_counts.g_flops.memory_q[r];

    a_stored_count :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        left[r] == '0 || stored[r] == left[r]);

    a_copies_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(left[r]) <= PORTS);
  end

  assign seen = u_dut.forward_q ? u_dut.forward_data_q : u_dut.u_counts.g_flops.rdata_q;

  a_seen_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !read_q || seen == left[read_row_q]);

endmodule
