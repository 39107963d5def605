// Cut point for the composed proof: input-buffer queues whose outputs are free and bound by its contract.
module rsf_input_buffer_queues
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned N       = CFG.ports_per_module,
    localparam int unsigned QUEUES  = im_queues(CFG),
    localparam int unsigned ROW_AW  = $clog2(CFG.ib_cells / CFG.ports_per_module),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned ENQ_W   = $clog2(WRITES_PER_CYCLE + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1),
    localparam int unsigned CELLS_W = CELL_ADDR_W + 2
) (
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  logic              [                 1:0]                  phase_i,
    input  logic                                                      enable_i,
    // enqueue, in order
    input  logic              [WRITES_PER_CYCLE-1:0]                  enq_valid_i,
    input  logic              [WRITES_PER_CYCLE-1:0][    QUEUE_W-1:0] enq_queue_i,
    input  rsf_queue_entry_t  [WRITES_PER_CYCLE-1:0]                  enq_entry_i,
    input  rsf_seg_info_t     [WRITES_PER_CYCLE-1:0]                  enq_seg_i,
    // rows of broken packets (packet build)
    input  logic              [               N-1:0]                  free_busy_i,
    output logic              [               N-1:0]                  free_valid_o,
    output logic              [               N-1:0][     ROW_AW-1:0] free_row_o,
    output logic              [               N-1:0][    LPORT_W-1:0] free_port_o,
    output logic              [           ENQ_W-1:0]                  discards_o,
    // dequeue
    input  logic              [          QUEUES-1:0][      DEQ_W-1:0] deq_count_i,
    input  logic              [          QUEUES-1:0][      DEQ_W-1:0] deq_markers_i,
    output rsf_queue_entry_t  [          QUEUES-1:0][ PAGE_CELLS-1:0] front_o,
    output logic              [          QUEUES-1:0][    FRONT_W-1:0] front_count_o,
    // arbiter view
    output rsf_queue_counts_t                                         enq_counts_o,
    output logic              [     NUM_CLASSES-1:0]                  mc_head_valid_o,
    output logic              [     NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms_o,
    // placement, by queue number
    output logic              [       IM_QUEUES-1:0]                  tail_open_o,
    output logic              [       IM_QUEUES-1:0]                  tail_open_next_o,
    output logic              [               N-1:0]                  hold_room_o,
    // status
    output logic              [         CELLS_W-1:0]                  cells_o,
    output logic              [     NUM_CLASSES-1:0][      ENQ_W-1:0] mc_enq_o,
    output logic              [     NUM_CLASSES-1:0][    CELLS_W-1:0] mc_closed_o,
    output logic                                                      parity_error_o
);

  (* anyseq *) logic [N-1:0] free_valid;
  (* anyseq *) logic [N-1:0][ROW_AW-1:0] free_row;
  (* anyseq *) logic [N-1:0][LPORT_W-1:0] free_port;
  (* anyseq *) logic [ENQ_W-1:0] discards;
  (* anyseq *) rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front;
  (* anyseq *) logic [QUEUES-1:0][FRONT_W-1:0] front_count;
  (* anyseq *) rsf_queue_counts_t enq_counts;
  (* anyseq *) logic [NUM_CLASSES-1:0] mc_head_valid;
  (* anyseq *) logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms;
  (* anyseq *) logic [IM_QUEUES-1:0] tail_open;
  (* anyseq *) logic [IM_QUEUES-1:0] tail_open_next;
  (* anyseq *) logic [N-1:0] hold_room;
  (* anyseq *) logic [CELLS_W-1:0] cells;
  (* anyseq *) logic [NUM_CLASSES-1:0][ENQ_W-1:0] mc_enq;
  (* anyseq *) logic [NUM_CLASSES-1:0][CELLS_W-1:0] mc_closed;
  (* anyseq *) logic parity_error;

  assign free_valid_o = free_valid;
  assign free_row_o = free_row;
  assign free_port_o = free_port;
  assign discards_o = discards;
  assign front_o = front;
  assign front_count_o = front_count;
  assign enq_counts_o = enq_counts;
  assign mc_head_valid_o = mc_head_valid;
  assign mc_head_oms_o = mc_head_oms;
  assign tail_open_o = tail_open;
  assign tail_open_next_o = tail_open_next;
  assign hold_room_o = hold_room;
  assign cells_o = cells;
  assign mc_enq_o = mc_enq;
  assign mc_closed_o = mc_closed;
  assign parity_error_o = parity_error;

endmodule
