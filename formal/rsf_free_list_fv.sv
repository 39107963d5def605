// Proof harness for one free list, with a user that gives back only the items it holds.
module rsf_free_list_fv #(
    parameter  int unsigned ITEMS    = 8,
    parameter  int unsigned FIRST    = 0,
    parameter  bit          CONTRACT = 1'b0,          // driven only by the contract's takes
    localparam int unsigned ITEM_W   = $clog2(ITEMS)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              push_i,
    input logic [ITEM_W-1:0] push_item_i,
    input logic              pop_i
);

  // Every run starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  logic available;
  logic [ITEM_W-1:0] head;
  logic [$clog2(ITEMS+1)-1:0] count;
  logic parity_error;

  rsf_output_buffer_free_list #(
      .ITEMS(ITEMS),
      .FIRST(FIRST)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .push_i        (push_i),
      .push_item_i   (push_item_i),
      .pop_i         (pop_i),
      .available_o   (available),
      .head_o        (head),
      .count_o       (count),
      .parity_error_o(parity_error)
  );

  if (CONTRACT) begin : g_contract
    // The checker's ownership bits are the contract's, which ties its induction invariants to it.
    a_same_owners :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.u_free_list_sva.held_q == u_dut.u_free_contract.held_q
        && u_dut.u_free_list_sva.pushed_q == u_dut.u_free_contract.pushed_q);
  end else begin : g_user
    // The user gives back only items it holds and takes an item only when one is available.
    always_comb begin
      if (rst_ni) begin
        assume (!push_i || u_dut.u_free_list_sva.held_q[push_item_i]);
        assume (!pop_i || available);
      end
    end

    // ---------------------------------------------------------------- PARITY
    // The induction invariants are in the checker, which names the RAM words.
    // Items go through the RAM unchanged, so the stored parity never fails.
    a_no_parity_error :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_error);
  end

endmodule
