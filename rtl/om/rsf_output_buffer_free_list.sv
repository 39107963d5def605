// Free list of row or page numbers, filled from a counter after reset and recycled through a RAM.
module rsf_output_buffer_free_list #(
    parameter int unsigned ITEMS = 256,
    parameter int unsigned FIRST = 0,  // items below FIRST are owned by the user at reset
    localparam int unsigned ITEM_W = (ITEMS > 1) ? $clog2(ITEMS) : 1,
    localparam int unsigned COUNT_W = $clog2(ITEMS + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [ ITEM_W-1:0] push_item_i,
    input  logic               pop_i,
    output logic               available_o,
    output logic [ ITEM_W-1:0] head_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               parity_error_o
);

  // Kept as its own model class so the simulator builds it once for all instances.
  /* verilator no_inline_module */

  localparam int unsigned ENTRY_W = ITEM_W + 1;
  localparam int unsigned PREFETCH = 3;
  localparam logic [COUNT_W-1:0] LAST_SLOT = COUNT_W'(ITEMS - 1);

  // ---------------------------------------------------------------- STATE
  logic [COUNT_W-1:0] fresh_q;  // next item never handed out
  logic [COUNT_W-1:0] write_slot_q;
  logic [COUNT_W-1:0] read_slot_q;
  logic [COUNT_W-1:0] stored_q;  // items in the RAM
  logic [PREFETCH-1:0][ITEM_W-1:0] prefetch_q;
  logic [1:0] prefetch_count_q;
  logic inflight_q;
  logic [COUNT_W-1:0] count_q;

  logic fresh_left;
  logic take_prefetch;
  logic take_fresh;
  logic issue_read;
  logic [ENTRY_W-1:0] read_entry;
  logic [ITEM_W-1:0] arriving;

  assign fresh_left = 32'(fresh_q) < ITEMS;
  assign take_prefetch = pop_i && prefetch_count_q != '0;
  assign take_fresh = pop_i && prefetch_count_q == '0;
  assign issue_read = stored_q != '0 && 32'(prefetch_count_q) + 32'(inflight_q) < PREFETCH;
  assign arriving = read_entry[ITEM_W-1:0];

  assign available_o = prefetch_count_q != '0 || fresh_left;
  assign head_o = (prefetch_count_q != '0) ? prefetch_q[0] : fresh_q[ITEM_W-1:0];
  assign count_o = count_q;
  assign parity_error_o = inflight_q && ^read_entry;

  // ---------------------------------------------------------------- RECYCLED ITEMS
  // Slot counters past the end only come from state before reset, so they read as slot 0.
  logic [ITEM_W-1:0] write_address;
  logic [ITEM_W-1:0] read_address;

  assign write_address = (32'(write_slot_q) < ITEMS) ? write_slot_q[ITEM_W-1:0] : '0;
  assign read_address  = (32'(read_slot_q) < ITEMS) ? read_slot_q[ITEM_W-1:0] : '0;

  rsf_ram_1r1w #(
      .WIDTH(ENTRY_W),
      .DEPTH(ITEMS)
  ) u_ram (
      .clk_i  (clk_i),
      .we_i   (push_i),
      .waddr_i(write_address),
      .wdata_i({^push_item_i, push_item_i}),
      .re_i   (issue_read),
      .raddr_i(read_address),
      .rdata_o(read_entry)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fresh_q          <= COUNT_W'(FIRST);
      write_slot_q     <= '0;
      read_slot_q      <= '0;
      stored_q         <= '0;
      prefetch_q       <= '0;
      prefetch_count_q <= '0;
      inflight_q       <= 1'b0;
      count_q          <= COUNT_W'(ITEMS - FIRST);
    end else begin
      if (take_fresh) begin
        fresh_q <= fresh_q + 1'b1;
      end
      if (push_i) begin
        write_slot_q <= (write_slot_q == LAST_SLOT) ? '0 : write_slot_q + 1'b1;
      end
      if (issue_read) begin
        read_slot_q <= (read_slot_q == LAST_SLOT) ? '0 : read_slot_q + 1'b1;
      end
      stored_q   <= stored_q + COUNT_W'(push_i) - COUNT_W'(issue_read);
      inflight_q <= issue_read;
      count_q    <= count_q + COUNT_W'(push_i) - COUNT_W'(pop_i);

      // Prefetch shift and fill
      begin
        logic [PREFETCH-1:0][ITEM_W-1:0] shifted;
        logic [1:0] kept;
        shifted = prefetch_q;
        kept = prefetch_count_q;
        if (take_prefetch) begin
          for (int e = 0; e < PREFETCH - 1; e++) begin
            shifted[e] = prefetch_q[e+1];
          end
          kept = kept - 1'b1;
        end
        if (inflight_q) begin
          shifted[kept] = arriving;
          kept = kept + 1'b1;
        end
        prefetch_q       <= shifted;
        prefetch_count_q <= kept;
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_pop_available :
  assert property (pop_i |-> available_o);
  a_no_overflow :
  assert property (push_i |-> 32'(count_q) < ITEMS);
  a_count_bound :
  assert property (32'(count_q) <= ITEMS);
  a_count_sum :
  assert property (32'(count_q) == ITEMS - 32'(fresh_q) + 32'(stored_q)
      + 32'(prefetch_count_q) + 32'(inflight_q));
  a_prefetch_bound :
  assert property (32'(prefetch_count_q) + 32'(inflight_q) <= PREFETCH);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
