// Queue RSF_INDEX of the cell build's queue block, laid out as rsf_input_buffer_queue_0 to _9.
module `RSF_DESIGN_NAME
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG         = RSF_CFG_FULL,
    localparam int unsigned QUEUES      = im_queues(CFG),
    localparam int unsigned MCAST_PAGES = mcast_limit(CFG) * CFG.modules / PAGE_CELLS,
    // Pages of the cell build. The packet build adds pages for the open packets of its hold.
    localparam int unsigned PAGES       = CFG.ib_cells / PAGE_CELLS + 2 * QUEUES + MCAST_PAGES,
    localparam int unsigned PAGE_W      = $clog2(PAGES),
    localparam int unsigned FIRST_SPARE = `RSF_INDEX,
    localparam int unsigned FRONT_W     = $clog2(FRONT_CELLS + 1),
    localparam int unsigned ENQ_W       = $clog2(WRITES_PER_CYCLE + 1),
    localparam int unsigned DEQ_W       = $clog2(PAGE_CELLS + 1),
    localparam int unsigned PTR_W       = PAGE_W + 1,
    localparam int unsigned CELLS_W     = CELL_ADDR_W + 2
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  logic                                    enable_i,
    input  logic             [           ENQ_W-1:0] enq_count_i,
    input  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry_i,
    input  logic             [           DEQ_W-1:0] deq_count_i,
    output rsf_queue_entry_t [      PAGE_CELLS-1:0] front_o,
    output logic             [         FRONT_W-1:0] front_count_o,
    output logic                                    flush_req_o,
    output logic                                    flush_urgent_o,
    input  logic                                    flush_grant_i,
    output logic             [           PTR_W-1:0] flush_page_o,
    output rsf_queue_entry_t [      PAGE_CELLS-1:0] flush_entries_o,
    input  logic             [           PTR_W-1:0] new_spare_i,
    output logic                                    refill_req_o,
    input  logic                                    refill_grant_i,
    output logic             [           PTR_W-1:0] refill_page_o,
    input  logic                                    refill_valid_i,
    input  rsf_queue_entry_t [      PAGE_CELLS-1:0] refill_entries_i,
    input  logic             [           PTR_W-1:0] refill_next_i,
    output logic                                    tail_open_o,
    output logic                                    tail_open_next_o,
    output logic             [         CELLS_W-1:0] cells_o,
    output logic                                    parity_error_o
);

  if (FIRST_SPARE >= QUEUES) begin : g_no_queue
    $error("%m: queue %0d is beyond the %0d queues of this size", FIRST_SPARE, QUEUES);
  end

  rsf_input_buffer_queue #(
      .PAGE_W     (PAGE_W),
      .FIRST_SPARE(FIRST_SPARE)
  ) u_queue (
      .*
  );

endmodule
