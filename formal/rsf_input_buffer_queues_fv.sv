// Proof harness for the input-buffer queues alone, driven by free links and free dequeues.
module rsf_input_buffer_queues_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS   = 2,
    parameter  int unsigned CELLS   = 8,
    parameter  bit          PACKET  = 1'b0,
    localparam int unsigned QUEUES  = 4 * NUM_CLASSES + NUM_CLASSES,
    localparam int unsigned ROW_AW  = $clog2(CELLS / PORTS),
    localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1),
    localparam int unsigned DEQ_W   = $clog2(PAGE_CELLS + 1)
) (
    input logic                                                     clk_i,
    input logic                                                     rst_ni,
    input logic                                                     enable_i,
    input logic             [WRITES_PER_CYCLE-1:0]                  enq_valid_i,
    input logic             [WRITES_PER_CYCLE-1:0][      QUEUE_W-1:0] enq_queue_i,
    input rsf_queue_entry_t [WRITES_PER_CYCLE-1:0]                  enq_entry_i,
    input rsf_seg_info_t    [WRITES_PER_CYCLE-1:0]                  enq_seg_i,
    input logic             [           PORTS-1:0]                  free_busy_i,
    input logic             [          QUEUES-1:0][        DEQ_W-1:0] deq_count_i,
    input logic             [          QUEUES-1:0][        DEQ_W-1:0] deq_markers_i
);

`define RSF_IB_QUEUES u_dut
`include "rsf_input_buffer_fv.svh"

  // ---------------------------------------------------------------- UNIT
  logic [PORTS-1:0] free_valid;
  logic [PORTS-1:0][ROW_AW-1:0] free_row;
  logic [PORTS-1:0][LPORT_W-1:0] free_port;
  logic [ENQ_W-1:0] discards;
  rsf_queue_counts_t enq_counts;
  logic [NUM_CLASSES-1:0] mc_head_valid;
  logic [NUM_CLASSES-1:0][MAX_MODULES-1:0] mc_head_oms;
  logic [IM_QUEUES-1:0] tail_open;
  logic [IM_QUEUES-1:0] tail_open_next;
  logic [PORTS-1:0] hold_room;
  logic [COUNT_W-1:0] cells;
  logic [NUM_CLASSES-1:0][ENQ_W-1:0] mc_enq;
  logic [NUM_CLASSES-1:0][COUNT_W-1:0] mc_closed;
  logic parity_error;

  rsf_input_buffer_queues #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase),
      .enable_i        (enable_i),
      .enq_valid_i     (enq_valid_i),
      .enq_queue_i     (enq_queue_i),
      .enq_entry_i     (enq_entry_i),
      .enq_seg_i       (enq_seg_i),
      .free_busy_i     (free_busy_i),
      .free_valid_o    (free_valid),
      .free_row_o      (free_row),
      .free_port_o     (free_port),
      .discards_o      (discards),
      .deq_count_i     (deq_count_i),
      .deq_markers_i   (deq_markers_i),
      .front_o         (),
      .front_count_o   (),
      .enq_counts_o    (enq_counts),
      .mc_head_valid_o (mc_head_valid),
      .mc_head_oms_o   (mc_head_oms),
      .tail_open_o     (tail_open),
      .tail_open_next_o(tail_open_next),
      .hold_room_o     (hold_room),
      .cells_o         (cells),
      .mc_enq_o        (mc_enq),
      .mc_closed_o     (mc_closed),
      .parity_error_o  (parity_error)
  );

  // ---------------------------------------------------------------- PLACEMENT
  // Write placement decides a cycle before the link, on the tail flags and packet room of that
  // cycle, and stops deciding once the buffer freezes. None of this is in the write contract,
  // so the harness states it here as the real placement keeps it.
  logic enable_q;
  logic [IM_QUEUES-1:0] tail_open_q;
  logic [PORTS-1:0] hold_room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q    <= 1'b1;
      tail_open_q <= '1;
      hold_room_q <= '1;
    end else begin
      enable_q    <= enable_i;
      tail_open_q <= tail_open;
      hold_room_q <= hold_room;
    end
  end

  always_comb begin
    assume (enable_q || !enable_i);
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (enq_valid_i[slot]) begin
        assume (enable_q && number_used(32'(enq_queue_i[slot])) && tail_open_q[enq_queue_i[slot]]);
        assume (entry_ok(enq_entry_i[slot]) && 32'(enq_entry_i[slot].lport) < PORTS);
        assume (hold_room_q[enq_entry_i[slot].lport]);
        if (32'(enq_queue_i[slot]) >= 2 * MAX_MODULES) begin
          assume ((enq_entry_i[slot].oms >> K) == '0);
          assume (marker_tails_open(tail_open_q, enq_entry_i[slot].oms, enq_queue_i[slot][0]));
        end else begin
          assume (enq_entry_i[slot].oms == '0);
        end
        for (int unsigned other = slot + 1; other < WRITES_PER_CYCLE; other++) begin
          assume (!enq_valid_i[other] || enq_entry_i[other].lport != enq_entry_i[slot].lport);
        end
      end
    end
  end

  // ---------------------------------------------------------------- CELLS AND MARKERS
  // Every entry in a front, a tail, a live page or an open packet is a cell the contract owns.
  logic [CELLS-1:0] owned;
  logic [CELLS-1:0] queued_cells;
  logic [COUNT_W-1:0] queued_count;
  logic [COUNT_W-1:0] marker_count;

  assign owned = u_dut.u_queues_contract.owned_q;

  always_comb begin
    queued_cells = page_cells | hold_cells;
    queued_count = page_cell_count + hold_count;
    marker_count = page_marker_count;
    for (int unsigned q = 0; q < QUEUES; q++) begin
      queued_cells |= queue_cells[q];
      queued_count += queue_cell_count[q];
      marker_count += queue_marker_count[q];
    end
  end

  // ---------------------------------------------------------------- PROPERTIES




  a_markers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) u_dut.markers_q == marker_count);


  a_cells_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owned == queued_cells && 32'(queued_count) == 32'($countones(owned)));

endmodule
