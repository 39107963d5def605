// Free list checks shared by the formal proofs and the output buffer testbench.
module rsf_free_list_sva #(
    parameter  int unsigned ITEMS   = 8,
    parameter  int unsigned FIRST   = 0,
    localparam int unsigned ITEM_W  = (ITEMS > 1) ? $clog2(ITEMS) : 1,
    localparam int unsigned COUNT_W = $clog2(ITEMS + 1)
) (
    input logic                           clk_i,
    input logic                           rst_ni,
    input logic                           push_i,
    input logic [ ITEM_W-1:0]             push_item_i,
    input logic                           pop_i,
    input logic                           available_o,
    input logic [ ITEM_W-1:0]             head_o,
    input logic [COUNT_W-1:0]             count_o,
    input logic [COUNT_W-1:0]             fresh_i,
    input logic [COUNT_W-1:0]             write_slot_i,
    input logic [COUNT_W-1:0]             read_slot_i,
    input logic [COUNT_W-1:0]             stored_i,
    input logic [        2:0][ITEM_W-1:0] prefetch_i,
    input logic [        1:0]             prefetch_count_i,
    input logic                           inflight_i
);

  // ---------------------------------------------------------------- ITEMS HELD BY THE USER
  // held_q marks every item handed out and not yet given back, starting with those below FIRST.
  logic [  ITEMS-1:0] held_q;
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

  // ---------------------------------------------------------------- ITEMS ON THE LIST
  // Every item is held by the user or on the list exactly once: not yet handed out, in the RAM
  // between the read and write slots, on its way out of the RAM, or prefetched. These checks
  // name every RAM word and grow with the square of the items, so they are generated only for
  // the small lists of the formal proofs, and only for the flop model of the RAM.
  localparam int unsigned ENTRY_W = ITEM_W + 1;
  localparam int unsigned INDUCTION_ITEMS = 64;

  if (ITEMS <= INDUCTION_ITEMS) begin : g_induction
    logic [ITEMS-1:0][COUNT_W-1:0] copies;
    logic [ITEMS-1:0] in_window;
    logic [ITEMS-1:0] entry_good;
    logic [ITEMS-1:0][ENTRY_W-1:0] entry;
    logic [ENTRY_W-1:0] read_word;

    assign read_word = u_ram.g_flops.rdata_q;

    for (genvar s = 0; s < ITEMS; s++) begin : g_slot
      logic [COUNT_W-1:0] offset;

      assign entry[s] = u_ram.g_flops.memory_q[s];
      assign offset = (32'(s) >= 32'(read_slot_i)) ? COUNT_W'(s) - read_slot_i :
          COUNT_W'(s + ITEMS) - read_slot_i;
      assign in_window[s] = offset < stored_i;
      assign entry_good[s] = !in_window[s] || !(^entry[s]);
    end

    always_comb begin
      for (int i = 0; i < ITEMS; i++) begin
        copies[i] = COUNT_W'(i >= 32'(fresh_i));
        for (int s = 0; s < ITEMS; s++) begin
          copies[i] += COUNT_W'(in_window[s] && 32'(entry[s][ITEM_W-1:0]) == i);
        end
        copies[i] += COUNT_W'(inflight_i && 32'(read_word[ITEM_W-1:0]) == i);
        for (int e = 0; e < 3; e++) begin
          copies[i] += COUNT_W'(32'(e) < 32'(prefetch_count_i) && 32'(prefetch_i[e]) == i);
        end
      end
    end

    for (genvar i = 0; i < ITEMS; i++) begin : g_item
      a_once :
      assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(copies[i]) + 32'(held_q[i]) == 1);
    end

    a_entries_good :
    assert property (@(posedge clk_i) disable iff (!rst_ni) entry_good == '1);

    // Items go through the RAM unchanged, so the stored parity never fails.
    a_read_word_good :
    assert property (@(posedge clk_i) disable iff (!rst_ni) !inflight_i || !(^read_word));
  end

  // ---------------------------------------------------------------- SLOTS AND COUNTS
  a_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(write_slot_i) == (32'(read_slot_i) + 32'(stored_i)) % ITEMS
      && 32'(read_slot_i) < ITEMS && 32'(fresh_i) <= ITEMS
      && 32'(prefetch_count_i) + 32'(inflight_i) <= 3
      && 32'(count_o) == ITEMS - 32'(fresh_i) + 32'(stored_i)
      + 32'(prefetch_count_i) + 32'(inflight_i));

  // ---------------------------------------------------------------- READY ITEMS
  // An item given back reaches the prefetch three cycles later, so every item but those given
  // back in the last two cycles can be taken now.
  logic [1:0] pushed_q;  // gives back of the last two cycles

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pushed_q <= '0;
    end else begin
      pushed_q <= {pushed_q[0], push_i};
    end
  end

  a_young_stored :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_i) >= 32'(pushed_q[0])
      && 32'(stored_i) + 32'(inflight_i) >= 32'(pushed_q[0]) + 32'(pushed_q[1]));

  a_stored_moving :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(stored_i) <= 32'(pushed_q[0]) || inflight_i || prefetch_count_i >= 2'd2);

  a_ready_available :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(count_o) <= 32'(pushed_q[0]) + 32'(pushed_q[1]) || available_o);

endmodule

bind rsf_output_buffer_free_list rsf_free_list_sva #(
    .ITEMS(ITEMS),
    .FIRST(FIRST)
) u_free_list_sva (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (push_i),
    .push_item_i     (push_item_i),
    .pop_i           (pop_i),
    .available_o     (available_o),
    .head_o          (head_o),
    .count_o         (count_o),
    .fresh_i         (fresh_q),
    .write_slot_i    (write_slot_q),
    .read_slot_i     (read_slot_q),
    .stored_i        (stored_q),
    .prefetch_i      (prefetch_q),
    .prefetch_count_i(prefetch_count_q),
    .inflight_i      (inflight_q)
);
