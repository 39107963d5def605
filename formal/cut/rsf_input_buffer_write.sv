// Cut point for the composed proof: write placement whose outputs are free and bound by its contract.
module rsf_input_buffer_write
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    localparam int unsigned N        = CFG.ports_per_module,
    localparam int unsigned ROWS     = CFG.ib_cells / CFG.ports_per_module,
    localparam int unsigned ROW_AW   = $clog2(ROWS),
    localparam int unsigned FREE_W   = $clog2(ROWS + 1),
    localparam int unsigned WRITES_W = $clog2(WRITES_PER_CYCLE + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input logic decide_i,
    // ingress ports
    input logic [N-1:0] cell_valid_i,
    input rsf_cell_meta_t [N-1:0] cell_meta_i,
    output logic [N-1:0] cell_ready_o,
    input logic [IM_QUEUES-1:0] tail_open_i,
    input logic [IM_QUEUES-1:0] tail_open_next_i,
    input logic [N-1:0] hold_room_i,  // packet build
    // groups
    input logic [N-1:0] read_busy_i,
    input logic [N-1:0] free_push_i,
    input logic [N-1:0][ROW_AW-1:0] free_row_i,
    output logic [N-1:0] start_valid_o,
    output logic [N-1:0][LPORT_W-1:0] start_port_o,
    output logic [N-1:0][ROW_AW-1:0] start_row_o,
    output logic [N-1:0][FREE_W-1:0] open_rows_o,
    output logic [N-1:0][FREE_W-1:0] free_rows_o,
    // queues
    output logic [WRITES_PER_CYCLE-1:0] enq_valid_o,
    output logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] enq_queue_o,
    output rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry_o,
    // events
    output logic [WRITES_W-1:0] written_o,  // linked this cycle
    output logic [N-1:0] drop_o,
    output logic dropped_o,
    output logic parity_error_o
);

  (* anyseq *) logic [N-1:0] cell_ready;
  (* anyseq *) logic [N-1:0] start_valid;
  (* anyseq *) logic [N-1:0][LPORT_W-1:0] start_port;
  (* anyseq *) logic [N-1:0][ROW_AW-1:0] start_row;
  (* anyseq *) logic [N-1:0][FREE_W-1:0] open_rows;
  (* anyseq *) logic [N-1:0][FREE_W-1:0] free_rows;
  (* anyseq *) logic [WRITES_PER_CYCLE-1:0] enq_valid;
  (* anyseq *) logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] enq_queue;
  (* anyseq *) rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry;
  (* anyseq *) logic [WRITES_W-1:0] written;
  (* anyseq *) logic [N-1:0] drop;
  (* anyseq *) logic parity_error;

  assign cell_ready_o = cell_ready;
  assign start_valid_o = start_valid;
  assign start_port_o = start_port;
  assign start_row_o = start_row;
  assign open_rows_o = open_rows;
  assign free_rows_o = free_rows;
  assign enq_valid_o = enq_valid;
  assign enq_queue_o = enq_queue;
  assign enq_entry_o = enq_entry;
  assign written_o = written;
  assign drop_o = drop;
  assign dropped_o = drop != '0;
  assign parity_error_o = parity_error;

endmodule
