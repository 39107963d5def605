// Hand-off contract of an output queue: the copies it owns between append and dequeue.
module rsf_output_buffer_queue_contract #(
    parameter  int unsigned APPENDS      = 4,
    parameter  int unsigned CELLS        = 32,
    localparam int unsigned ADDR_W       = $clog2(CELLS),
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input logic [     APPENDS-1:0]             append_i,
    input logic [     APPENDS-1:0][ADDR_W-1:0] append_addr_i,
    input logic [     APPENDS-1:0]             append_flip_i,
    input logic                                dequeue_i,
    input logic                                head_ready_i,
    input logic [      ADDR_W-1:0]             head_addr_i,
    input logic                                head_parity_ok_i,
    input logic [CELL_COUNT_W-1:0]             count_i,
    input logic                                parity_error_i
);

  // ---------------------------------------------------------------- OWNERSHIP
  logic [CELLS-1:0] owned_q;
  logic kept_q;  // a ready head was left in place
  logic [ADDR_W-1:0] kept_addr_q;
  logic kept_parity_q;
  logic tainted_q;  // an entry was stored with its parity flipped
  logic stepping_q;
  logic [CELL_COUNT_W-1:0] next_count_q;  // count after the last cycle's appends and dequeue

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q     <= '0;
      kept_q      <= 1'b0;
      kept_addr_q <= '0;
      kept_parity_q <= 1'b0;
      tainted_q   <= 1'b0;
      stepping_q  <= 1'b0;
      next_count_q <= '0;
    end else begin
      if (dequeue_i) owned_q[head_addr_i] <= 1'b0;
      for (int a = 0; a < APPENDS; a++) begin
        if (append_i[a]) owned_q[append_addr_i[a]] <= 1'b1;
      end
      kept_q      <= head_ready_i && !dequeue_i;
      kept_addr_q <= head_addr_i;
      kept_parity_q <= head_parity_ok_i;
      if ((append_i & append_flip_i) != '0) tainted_q <= 1'b1;
      stepping_q <= 1'b1;
      next_count_q <= count_i + CELL_COUNT_W'($countones(append_i)) - CELL_COUNT_W'(dequeue_i);
    end
  end

  // ---------------------------------------------------------------- TAKES
  for (genvar a = 0; a < APPENDS; a++) begin : g_append
    a_takes_new_copy :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !append_i[a] || 32'(append_addr_i[a]) < CELLS && !owned_q[append_addr_i[a]]);

    for (genvar b = a + 1; b < APPENDS; b++) begin : g_other
      a_takes_distinct :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(append_i[a] && append_i[b]) || append_addr_i[a] != append_addr_i[b]);
    end
  end

  a_takes_dequeue_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dequeue_i || head_ready_i);

  // ---------------------------------------------------------------- GIVES
  // The count moves with the appends and dequeues, so it is the number of copies owned.
  a_gives_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_i == (stepping_q ? next_count_q : '0));

  a_gives_count_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_i) == $countones(owned_q));

  a_gives_head_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !head_ready_i || 32'(head_addr_i) < CELLS && owned_q[head_addr_i]);

  a_gives_head_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !kept_q || head_ready_i && head_addr_i == kept_addr_q);

  // The parity bit is stored with the address, so a kept head keeps its verdict even after a
  // flip was injected.
  a_gives_kept_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !kept_q || head_parity_ok_i == kept_parity_q);

  a_gives_head_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || tainted_q)
      !head_ready_i || head_parity_ok_i);

  a_gives_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni || tainted_q) !parity_error_i);

endmodule

bind rsf_output_buffer_queue rsf_output_buffer_queue_contract #(
    .APPENDS(APPENDS),
    .CELLS  (CFG.ob_cells)
) u_queue_contract (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .append_i        (append_i),
    .append_addr_i   (append_addr_i),
    .append_flip_i   (append_flip_i),
    .dequeue_i       (dequeue_i),
    .head_ready_i    (head_ready_o),
    .head_addr_i     (head_addr_o),
    .head_parity_ok_i(head_parity_ok_o),
    .count_i         (count_o),
    .parity_error_i  (parity_error_o)
);
