// Types shared by the input buffer, the transfer stage and the input module.
package rsf_im_pkg;

  import rsf_pkg::*;

  // ---------------------------------------------------------------- QUEUE ENTRY
  // A marker stands for one multicast copy in the unicast queue of its OM and class. It
  // carries the address of its multicast cell and the cell's arrival number in {oms, lport}.
  typedef struct packed {
    logic                   parity;  // even parity over the other fields
    logic                   marker;
    logic [MAX_MODULES-1:0] oms;     // multicast OM set, zero for unicast
    logic [LPORT_W-1:0]     lport;   // source local port
    logic [CELL_ADDR_W-1:0] addr;    // group and row
  } rsf_queue_entry_t;

  localparam int unsigned ENTRY_W = $bits(rsf_queue_entry_t);
  localparam int unsigned FRONT_CELLS = 2 * PAGE_CELLS;  // head page and prefetched page
  localparam int unsigned TAIL_CELLS = 3 * PAGE_CELLS;
  localparam int unsigned WRITES_PER_CYCLE = 4;
  localparam int unsigned WINDOW_W = 2;  // start cycle inside the read window
  localparam int unsigned MC_NUMBER_W = MAX_MODULES + LPORT_W;

  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [MC_NUMBER_W-1:0] marker_number(rsf_queue_entry_t entry);
    return {entry.oms, entry.lport};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic rsf_queue_entry_t seal_entry(rsf_queue_entry_t entry);
    rsf_queue_entry_t sealed = entry;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  function automatic logic entry_ok(rsf_queue_entry_t entry);
    return ^entry == 1'b0;
  endfunction

  // A multicast cell links a marker into the unicast queue of each of its OMs, so it moves only
  // when every one of those tails is open.
  function automatic logic marker_tails_open(logic [IM_QUEUES-1:0] tail_open,
                                             logic [MAX_MODULES-1:0] oms, logic cls);
    logic open;
    open = 1'b1;
    for (int unsigned om = 0; om < MAX_MODULES; om++) begin
      if (oms[om] && !tail_open[uq_index(om, 32'(cls))]) begin
        open = 1'b0;
      end
    end
    return open;
  endfunction

  // ---------------------------------------------------------------- READ PLAN
  localparam int unsigned PLAN_COUNT_W = 4;  // cells of one queue in one plan

  // A cell or marker of the plan, registered between its two stages.
  typedef struct packed {
    logic                   ok;
    logic                   marker;
    logic                   copy;     // marker of a newer cell, read on its own
    logic                   give_up;  // marker of a newer cell whose path is out of service
    logic                   advance;  // marker taken moves the marker count of its queue
    logic [MC_NUMBER_W-1:0] number;
    logic                   send;
    logic [QUEUE_W-1:0]     queue_index;
    logic [CELL_ADDR_W-1:0] addr;
    logic [LINK_W-1:0]      link;
    logic [LPORT_W-1:0]     lport;
  } rsf_plan_item_t;

  localparam int unsigned PLAN_SLOT_W = $clog2(BANKS_PER_GROUP + 1);  // start slot in a group

  // Stage 1 registers of the plan, read by stage 2 in phase 2.
  typedef struct packed {
    logic valid;
    rsf_plan_item_t [PAGE_CELLS-1:0] bulk_item;
    logic [PAGE_CELLS-1:0] bulk_class;
    logic [MOD_W-1:0] bulk_om;  // zero without a bulk run
    rsf_plan_item_t [MAX_MODULES-1:0] single_item;
    logic [IM_QUEUES-1:0][PLAN_COUNT_W-1:0] requested;  // cells planned from each queue
    logic [NUM_CLASSES-1:0] mc_read;
    logic [NUM_CLASSES-1:0] mc_leave;
    logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] copies;
    logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] removed;
    logic [NUM_CLASSES-1:0][PLAN_SLOT_W-1:0] mc_slot;  // start slot of each head read
    rsf_queue_entry_t [NUM_CLASSES-1:0] head_entry;
    logic [PAGE_CELLS-1:0][PAGE_CELLS-1:0] bulk_pair;
    logic [MAX_MODULES-1:0][PAGE_CELLS-1:0] bulk_single_pair;
    logic [MAX_MODULES-1:0][MAX_MODULES-1:0] single_pair;
    logic [MAX_MODULES-1:0][MAX_MODULES-1:0] same_cell;
    logic [MAX_MODULES-1:0] single_start;
    logic [MAX_MODULES-1:0] bulk_cell;
  } rsf_plan_stage_t;

  // ---------------------------------------------------------------- READ STREAM
  // Tag of one bank read, returned with its row one cycle after the bank access.
  typedef struct packed {
    logic                   valid;
    logic                   slot;    // parity of the slot the cell is sent in
    logic [LINK_W-1:0]      link;
    logic [MAX_MODULES-1:0] copies;  // direct links of a multicast read, link unused
  } rsf_read_tag_t;

  // Links bound by the read plan of one slot, handed to the transfer at phase 3.
  typedef struct packed {
    logic                 valid;
    logic                 slot;
    logic [MAX_LINKS-1:0] bound;
    logic [MOD_W-1:0]     bulk_om;
  } rsf_link_plan_t;

  // One read start in the window of a group.
  typedef struct packed {
    logic                   valid;
    logic                   release_row;  // last read of the cell, frees its row
    logic                   send;         // data goes to the transfer
    logic                   mcast;
    logic [CELL_ADDR_W-1:0] addr;
    logic [LINK_W-1:0]      link;
    logic [MAX_MODULES-1:0] copies;
    logic [LPORT_W-1:0]     lport;
  } rsf_read_start_t;

  // ---------------------------------------------------------------- BANK ROW
  function automatic logic [SIDE_W-1:0] meta_side(rsf_cell_meta_t meta);
    return SIDE_W'(meta >> MAX_PORTS);
  endfunction

endpackage
