// Proof harness for one output queue, with appends and dequeues as the buffer makes them.
module rsf_output_buffer_queue_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS    = 2,
    parameter  bit          CONTRACT = 1'b0,          // driven only by the contract's takes
    localparam int unsigned CELLS    = 8 * PORTS,
    localparam int unsigned ADDR_W   = $clog2(CELLS)
) (
    input logic                         clk_i,
    input logic                         rst_ni,
    input logic [PORTS-1:0]             append_i,
    input logic [PORTS-1:0][ADDR_W-1:0] append_addr_i,
    input logic [PORTS-1:0]             append_flip_i,  // free only against the contract
    input logic                         dequeue_i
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
      .append_flip_i   (CONTRACT ? append_flip_i : '0),
      .dequeue_i       (dequeue_i),
      .head_ready_o    (head_ready),
      .head_addr_o     (head_addr),
      .head_parity_ok_o(head_parity_ok),
      .count_o         (count),
      .parity_error_o  (parity_error)
  );

  a_head_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count == '0 || u_dut.u_queue_sva.g_induction.live
      [u_dut.u_queue_sva.head_page][u_dut.head_slot_q]);

  if (CONTRACT) begin : g_contract
    localparam int unsigned PAGES = CELLS / PAGE_CELLS + 4;
    localparam int unsigned PAGE_ID_W = $clog2(PAGES);
    localparam int unsigned SLOT_W = $clog2(PAGE_CELLS);

    // ---------------------------------------------------------------- ENTRY OF EACH OWNED COPY
    // Every live entry holds an owned address at the place where that address was appended, and
    // every owned address is still there, so no two live entries hold the same address.
    logic [CELLS-1:0] owned;
    logic [CELLS-1:0][PAGE_ID_W-1:0] page_q;
    logic [CELLS-1:0][SLOT_W-1:0] slot_q;
    logic [PAGES-1:0][PAGE_CELLS-1:0] live;
    logic [PAGES-1:0][PAGE_CELLS-1:0][ADDR_W:0] entry;

    assign owned = u_dut.u_queue_contract.owned_q;
    assign live  = u_dut.u_queue_sva.g_induction.live;
    assign entry = u_dut.u_queue_sva.g_induction.entry;

    always_ff @(posedge clk_i) begin
      for (int a = 0; a < PORTS; a++) begin
        if (append_i[a]) begin
          page_q[append_addr_i[a]] <= u_dut.u_queue_sva.append_page[a];
          slot_q[append_addr_i[a]] <= u_dut.u_queue_sva.append_slot[a];
        end
      end
    end

    for (genvar x = 0; x < PAGES; x++) begin : g_page
      for (genvar s = 0; s < PAGE_CELLS; s++) begin : g_slot
        logic [ADDR_W-1:0] addr;

        assign addr = entry[x][s][ADDR_W-1:0];

        a_live_owned :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            !live[x][s] || owned[addr] && 32'(page_q[addr]) == x && 32'(slot_q[addr]) == s);
      end
    end

    for (genvar c = 0; c < CELLS; c++) begin : g_copy
      a_owned_live :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !owned[c] || 32'(page_q[c]) < PAGES && live[page_q[c]][slot_q[c]]
          && 32'(entry[page_q[c]][slot_q[c]][ADDR_W-1:0]) == c);
    end

    a_page_owners :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.u_free_pages.u_free_list_sva.held_q == u_dut.u_free_pages.u_free_contract.held_q
        && u_dut.u_free_pages.u_free_list_sva.pushed_q
        == u_dut.u_free_pages.u_free_contract.pushed_q);
  end else begin : g_user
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
  end

endmodule
