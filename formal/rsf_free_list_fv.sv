// Proof harness for one free list, with a user that gives back only the items it holds.
module rsf_free_list_fv #(
    parameter  int unsigned ITEMS  = 8,
    parameter  int unsigned FIRST  = 0,
    localparam int unsigned ITEM_W = $clog2(ITEMS)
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

  // The user gives back only items it holds and takes an item only when one is available.
  always_comb begin
    if (rst_ni) begin
      assume (!push_i || u_dut.u_free_list_sva.held_q[push_item_i]);
      assume (!pop_i || available);
    end
  end

  // ---------------------------------------------------------------- INDUCTION HELPERS
  // Every item is either held by the user or on the list exactly once: not yet handed out,
  // in the RAM between the read and write slots, on its way out of the RAM, or prefetched.
  localparam int unsigned ENTRY_W = ITEM_W + 1;
  localparam int unsigned COUNT_W = $clog2(ITEMS + 1);

  logic [ITEMS-1:0][COUNT_W-1:0] copies;
  logic [ITEMS-1:0] in_window;
  logic [ITEMS-1:0] entry_good;
  logic [ITEMS-1:0][ENTRY_W-1:0] entry;
  logic [ENTRY_W-1:0] read_word;

  assign read_word = u_dut.u_ram.g_flops.rdata_q;

  for (genvar s = 0; s < ITEMS; s++) begin : g_slot
    logic [COUNT_W-1:0] offset;

    assign entry[s] = u_dut.u_ram.g_flops.memory_q[s];
    assign offset = (32'(s) >= 32'(u_dut.read_slot_q)) ? COUNT_W'(s) - u_dut.read_slot_q :
        COUNT_W'(s + ITEMS) - u_dut.read_slot_q;
    assign in_window[s] = offset < u_dut.stored_q;
    assign entry_good[s] = !in_window[s] || !(^entry[s]);
  end

  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      copies[i] = COUNT_W'(i >= 32'(u_dut.fresh_q));
      for (int s = 0; s < ITEMS; s++) begin
        copies[i] += COUNT_W'(in_window[s] && 32'(entry[s][ITEM_W-1:0]) == i);
      end
      copies[i] += COUNT_W'(u_dut.inflight_q && 32'(read_word[ITEM_W-1:0]) == i);
      for (int e = 0; e < 3; e++) begin
        copies[i] += COUNT_W'(32'(e) < 32'(u_dut.prefetch_count_q)
            && 32'(u_dut.prefetch_q[e]) == i);
      end
    end
  end

  for (genvar i = 0; i < ITEMS; i++) begin : g_item
    a_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(copies[i]) + 32'(u_dut.u_free_list_sva.held_q[i]) == 1);
  end

  a_entries_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni) entry_good == '1);

  a_read_word_good :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.inflight_q || !(^read_word));

  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(u_dut.write_slot_q) == (32'(u_dut.read_slot_q) + 32'(u_dut.stored_q)) % ITEMS
      && 32'(u_dut.read_slot_q) < ITEMS && 32'(u_dut.fresh_q) <= ITEMS
      && 32'(u_dut.prefetch_count_q) + 32'(u_dut.inflight_q) <= 3
      && 32'(u_dut.count_q) == ITEMS - 32'(u_dut.fresh_q) + 32'(u_dut.stored_q)
      + 32'(u_dut.prefetch_count_q) + 32'(u_dut.inflight_q));

  // Items go through the RAM unchanged, so the stored parity never fails.
  a_no_parity_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !parity_error);

endmodule
