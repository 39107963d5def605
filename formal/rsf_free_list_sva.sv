// Free list checks shared by the formal proofs and the output buffer testbench.
module rsf_free_list_sva #(
    parameter  int unsigned ITEMS   = 8,
    parameter  int unsigned FIRST   = 0,
    localparam int unsigned ITEM_W  = (ITEMS > 1) ? $clog2(ITEMS) : 1,
    localparam int unsigned COUNT_W = $clog2(ITEMS + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic [ ITEM_W-1:0] push_item_i,
    input logic               pop_i,
    input logic               available_o,
    input logic [ ITEM_W-1:0] head_o,
    input logic [COUNT_W-1:0] count_o
);

  // ---------------------------------------------------------------- ITEMS HELD BY THE USER
  // held_q marks every item handed out and not yet given back, starting with those below FIRST.
  logic [ITEMS-1:0] held_q;
  logic [COUNT_W-1:0] held_count;

  localparam logic [ITEMS-1:0] FIRST_ITEMS = (ITEMS'(1) << FIRST) - ITEMS'(1);

  always_comb begin
    held_count = '0;
    for (int i = 0; i < ITEMS; i++) held_count += COUNT_W'(held_q[i]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= FIRST_ITEMS;
    end else begin
      for (int i = 0; i < ITEMS; i++) begin
        if (pop_i && 32'(head_o) == i) held_q[i] <= 1'b1;
        else if (push_i && 32'(push_item_i) == i) held_q[i] <= 1'b0;
      end
    end
  end

  // The user gives back only what it holds, and takes only what is offered.
  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !push_i || 32'(push_item_i) < ITEMS && held_q[push_item_i]);

  a_pop_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !pop_i || available_o);

  // No item is handed out twice, and the count is exactly the items not held.
  a_head_not_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !available_o || 32'(head_o) < ITEMS && !held_q[head_o]);

  a_count_exact :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_o) + 32'(held_count) == ITEMS);

endmodule

bind rsf_output_buffer_free_list rsf_free_list_sva #(
    .ITEMS(ITEMS),
    .FIRST(FIRST)
) u_free_list_sva (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .push_i     (push_i),
    .push_item_i(push_item_i),
    .pop_i      (pop_i),
    .available_o(available_o),
    .head_o     (head_o),
    .count_o    (count_o)
);
