// Cut point for the composed proof: read plan whose outputs are free and bound by its contract.
module rsf_input_buffer_plan
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned N       = CFG.ports_per_module,
    localparam int unsigned K       = CFG.modules,
    localparam int unsigned QUEUES  = im_queues(CFG),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input  logic                                                clk_i,
    input  logic                                                rst_ni,
    input  logic              [ MOD_W-1:0]                      im_index_i,
    input  logic              [       1:0]                      phase_i,
    input  logic                                                enable_i,
    input  rsf_mask_t                                           mask_i,
    input  logic                                                plan_valid_i,
    input  rsf_plan_t                                           plan_i,
    input  rsf_queue_entry_t  [QUEUES-1:0][     PAGE_CELLS-1:0] front_i,
    input  logic              [QUEUES-1:0][        FRONT_W-1:0] front_count_i,
    output logic              [QUEUES-1:0][          DEQ_W-1:0] deq_count_o,
    output logic              [QUEUES-1:0][          DEQ_W-1:0] deq_markers_o,
    output logic                                                credit_valid_o,
    output rsf_queue_counts_t                                   credit_o,
    output rsf_read_start_t   [     N-1:0][BANKS_PER_GROUP-1:0] starts_o,
    output logic                                                starts_slot_o,
    output rsf_link_plan_t                                      link_plan_o,
    output logic                                                parity_error_o,
    output logic              [ MOD_W+1:0]                      mc_no_path_o,
    output logic              [   MOD_W:0]                      om_drops_o
);

  (* anyseq *) logic [QUEUES-1:0][DEQ_W-1:0] deq_count;
  (* anyseq *) logic [QUEUES-1:0][DEQ_W-1:0] deq_markers;
  (* anyseq *) logic credit_valid;
  (* anyseq *) rsf_queue_counts_t credit;
  (* anyseq *) rsf_read_start_t [N-1:0][BANKS_PER_GROUP-1:0] starts;
  (* anyseq *) logic starts_slot;
  (* anyseq *) rsf_link_plan_t link_plan;
  (* anyseq *) logic parity_error;
  (* anyseq *) logic [MOD_W+1:0] mc_no_path;
  (* anyseq *) logic [MOD_W:0] om_drops;

  assign deq_count_o = deq_count;
  assign deq_markers_o = deq_markers;
  assign credit_valid_o = credit_valid;
  assign credit_o = credit;
  assign starts_o = starts;
  assign starts_slot_o = starts_slot;
  assign link_plan_o = link_plan;
  assign parity_error_o = parity_error;
  assign mc_no_path_o = mc_no_path;
  assign om_drops_o = om_drops;

endmodule
