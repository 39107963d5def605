// Flop FIFO with valid/ready on both sides and registered ready and valid.
module rsf_fifo #(
    parameter  type         T       = logic             [7:0],
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_valid_i,
    output logic               push_ready_o,
    input  T                   push_data_i,
    output logic               pop_valid_o,
    input  logic               pop_ready_i,
    output T                   pop_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [INDEX_W-1:0] LAST_INDEX = INDEX_W'(DEPTH - 1);

  // STATE
  T storage_q[DEPTH];
  logic [INDEX_W-1:0] write_index_q;
  logic [INDEX_W-1:0] read_index_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_next;
  logic push_ready_q;
  logic pop_valid_q;
  logic push;
  logic pop;

  assign push = push_valid_i && push_ready_q;
  assign pop  = pop_valid_q && pop_ready_i;

  always_comb begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  // CONTROL
  // Ready stays low through reset and the first cycle after it, so nothing is taken while the
  // FIFO is held in reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
      read_index_q  <= '0;
      count_q       <= '0;
      push_ready_q  <= 1'b0;
      pop_valid_q   <= 1'b0;
    end else begin
      if (push) begin
        write_index_q <= (write_index_q == LAST_INDEX) ? '0 : write_index_q + 1'b1;
      end
      if (pop) begin
        read_index_q <= (read_index_q == LAST_INDEX) ? '0 : read_index_q + 1'b1;
      end
      count_q      <= count_next;
      push_ready_q <= count_next != FULL_COUNT;
      pop_valid_q  <= count_next != '0;
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_index_q] <= push_data_i;
    end
  end

  assign push_ready_o = push_ready_q;
  assign pop_valid_o  = pop_valid_q;
  assign pop_data_o   = storage_q[read_index_q];
  assign count_o      = count_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // The assertions sample rst_ni on the clock, which is what Verilator reports as a mixed use.
  // verilator lint_off SYNCASYNCNET
  if (DEPTH < 1) begin : g_depth_check
    $error("rsf_fifo needs DEPTH of at least 1");
  end

  logic pop_stalled;

  assign pop_stalled = pop_valid_o && !pop_ready_i;

  default clocking cb @(posedge clk_i);
  endclocking

  a_count_bound :
  assert property (disable iff (!rst_ni) 32'(count_q) <= DEPTH);
  a_no_push_when_full :
  assert property (disable iff (!rst_ni) count_q == FULL_COUNT |-> !push_ready_o);
  a_no_pop_when_empty :
  assert property (disable iff (!rst_ni) count_q == '0 |-> !pop_valid_o);
  a_count_step :
  assert property (disable iff (!rst_ni) ##1 count_q == $past(count_next));
  a_pop_data_held :
  assert property (disable iff (!rst_ni) pop_stalled |=> pop_valid_o && $stable(pop_data_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
