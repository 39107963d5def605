// Proof harness for one output queue, with appends and dequeues as the buffer makes them.
module rsf_output_buffer_queue_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS  = 2,
    localparam int unsigned CELLS  = 8 * PORTS,
    localparam int unsigned ADDR_W = $clog2(CELLS)
) (
    input logic                          clk_i,
    input logic                          rst_ni,
    input logic [PORTS-1:0]              append_i,
    input logic [PORTS-1:0][ADDR_W-1:0] append_addr_i,
    input logic                          dequeue_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 0,
      ib_cells: 64,
      ob_cells: CELLS
  };

  // ---------------------------------------------------------------- RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // ---------------------------------------------------------------- UNIT
  logic head_ready;
  logic [ADDR_W-1:0] head_addr;
  logic head_parity_ok;
  logic [ADDR_W:0] count;
  logic parity_error;

  rsf_output_buffer_queue #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .append_i        (append_i),
      .append_addr_i   (append_addr_i),
      .append_flip_i   ('0),
      .dequeue_i       (dequeue_i),
      .head_ready_o    (head_ready),
      .head_addr_o     (head_addr),
      .head_parity_ok_o(head_parity_ok),
      .count_o         (count),
      .parity_error_o  (parity_error)
  );

  // A queue holds at most one entry per row, and its head is dequeued only when ready.
  always_comb begin
    if (rst_ni) begin
      assume (32'(count) + $countones(append_i) <= CELLS);
      assume (!dequeue_i || head_ready);
    end
  end

  a_no_parity_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_error);

  a_head_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !head_ready || head_parity_ok);

  a_head_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count == '0 || u_dut.u_queue_sva.g_induction.live
      [u_dut.u_queue_sva.head_page][u_dut.head_slot_q]);

endmodule
