// Read plan of an input buffer: binds planned cells to links and to bank-group starts.
module rsf_input_buffer_plan
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned N       = CFG.ports_per_module,
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic              [    MOD_W-1:0]                      im_index_i,
    input  logic              [          1:0]                      phase_i,
    input  logic                                                   enable_i,
    input  rsf_mask_t                                              mask_i,
    input  logic                                                   plan_valid_i,
    input  rsf_plan_t                                              plan_i,
    input  rsf_queue_entry_t  [IM_QUEUES-1:0][     PAGE_CELLS-1:0] front_i,
    input  logic              [IM_QUEUES-1:0][        FRONT_W-1:0] front_count_i,
    output logic              [IM_QUEUES-1:0][          DEQ_W-1:0] deq_count_o,
    output logic              [IM_QUEUES-1:0][          DEQ_W-1:0] deq_markers_o,
    output logic                                                   credit_valid_o,
    output rsf_queue_counts_t                                      credit_o,
    output rsf_read_start_t   [        N-1:0][BANKS_PER_GROUP-1:0] starts_o,
    output logic                                                   starts_slot_o,
    output rsf_link_plan_t                                         link_plan_o,
    output logic                                                   parity_error_o,
    output logic              [    MOD_W+1:0]                      mc_no_path_o,
    output logic              [      MOD_W:0]                      om_drops_o
);

  localparam int unsigned BULK_ITEMS = PAGE_CELLS;
  localparam int unsigned USE_W = $clog2(BANKS_PER_GROUP + 1);

  // STAGE 1 TO STAGE 2
  logic stage_valid;
  rsf_plan_item_t [BULK_ITEMS-1:0] bulk_item;
  logic [BULK_ITEMS-1:0] bulk_class;
  logic [MOD_W-1:0] bulk_om;
  rsf_plan_item_t [MAX_MODULES-1:0] single_item;
  logic [IM_QUEUES-1:0][PLAN_COUNT_W-1:0] requested;
  logic [NUM_CLASSES-1:0] mc_read;
  logic [NUM_CLASSES-1:0] mc_leave;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] copies;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] removed;
  logic [NUM_CLASSES-1:0][USE_W-1:0] mc_slot;
  rsf_queue_entry_t [NUM_CLASSES-1:0] head_entry;
  logic [BULK_ITEMS-1:0][BULK_ITEMS-1:0] bulk_pair;
  logic [MAX_MODULES-1:0][BULK_ITEMS-1:0] bulk_single_pair;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] single_pair;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] same_cell;
  logic [MAX_MODULES-1:0] single_start;
  logic [MAX_MODULES-1:0] bulk_cell;

  // STAGE 2 TO THE MULTICAST HEADS
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] marker_taken;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0][MC_NUMBER_W-1:0] marker_next;

  // STAGE 1
  rsf_input_buffer_plan_items #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_items (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .im_index_i        (im_index_i),
      .phase_i           (phase_i),
      .enable_i          (enable_i),
      .mask_i            (mask_i),
      .plan_valid_i      (plan_valid_i),
      .plan_i            (plan_i),
      .front_i           (front_i),
      .front_count_i     (front_count_i),
      .marker_taken_i    (marker_taken),
      .marker_next_i     (marker_next),
      .stage_valid_o     (stage_valid),
      .bulk_item_o       (bulk_item),
      .bulk_class_o      (bulk_class),
      .bulk_om_o         (bulk_om),
      .single_item_o     (single_item),
      .requested_o       (requested),
      .mc_read_o         (mc_read),
      .mc_leave_o        (mc_leave),
      .copies_o          (copies),
      .removed_o         (removed),
      .mc_slot_o         (mc_slot),
      .head_entry_o      (head_entry),
      .bulk_pair_o       (bulk_pair),
      .bulk_single_pair_o(bulk_single_pair),
      .single_pair_o     (single_pair),
      .same_cell_o       (same_cell),
      .single_start_o    (single_start),
      .bulk_cell_o       (bulk_cell),
      .parity_error_o    (parity_error_o)
  );

  // STAGE 2
  rsf_input_buffer_plan_accept #(
      .CFG(CFG)
  ) u_accept (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .phase_i           (phase_i),
      .stage_valid_i     (stage_valid),
      .bulk_item_i       (bulk_item),
      .bulk_class_i      (bulk_class),
      .bulk_om_i         (bulk_om),
      .single_item_i     (single_item),
      .requested_i       (requested),
      .mc_read_i         (mc_read),
      .mc_leave_i        (mc_leave),
      .copies_i          (copies),
      .removed_i         (removed),
      .mc_slot_i         (mc_slot),
      .head_entry_i      (head_entry),
      .bulk_pair_i       (bulk_pair),
      .bulk_single_pair_i(bulk_single_pair),
      .single_pair_i     (single_pair),
      .same_cell_i       (same_cell),
      .single_start_i    (single_start),
      .bulk_cell_i       (bulk_cell),
      .marker_taken_o    (marker_taken),
      .marker_next_o     (marker_next),
      .deq_count_o       (deq_count_o),
      .deq_markers_o     (deq_markers_o),
      .credit_valid_o    (credit_valid_o),
      .credit_o          (credit_o),
      .starts_o          (starts_o),
      .starts_slot_o     (starts_slot_o),
      .link_plan_o       (link_plan_o),
      .mc_no_path_o      (mc_no_path_o),
      .om_drops_o        (om_drops_o)
  );

endmodule
