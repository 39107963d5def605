// Read plan of the packet build with the start type of the output buffer.
module rsf_output_buffer_desc_plan_block
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    localparam int unsigned N = CFG.ports_per_module,
    localparam int unsigned G = N,
    localparam int unsigned ADDR_W = $clog2(CFG.ob_cells),
    localparam int unsigned TX_CELLS = 4,
    localparam int unsigned TX_W = $clog2(TX_CELLS),
    localparam int unsigned ROW_ADDR_W = $clog2(CFG.ob_cells / G),
    localparam int unsigned PORT_IW = $clog2(N),
    localparam type start_t = struct packed {
      logic valid;
      logic write;
      logic [ROW_ADDR_W-1:0] row;
      logic [LINK_W-1:0] link;
      logic buffer;
      logic [PORT_IW-1:0] port;
      logic [TX_W-1:0] slot;
      logic cls;
    }
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input logic frozen_i,
    input logic [N-1:0] tx_room_i,
    input logic [N-1:0][TX_W-1:0] tx_slot_i,
    input logic read_valid_i[N],
    output logic read_ready_o[N],
    input logic [ADDR_W-1:0] read_addr_i[N],
    input logic release_valid_i[N],
    output logic release_ready_o[N],
    input logic [ADDR_W-1:0] release_addr_i[N],
    input logic [G-1:0] read_start_i,
    output logic [N-1:0] planned_o,  // reads, each with a FIFO slot
    output logic [N-1:0] read_taken_o,
    output logic [N-1:0] release_taken_o,
    output logic [G-1:0][SLOT_CYCLES-1:0] plan_busy_o,
    output start_t [G-1:0][SLOT_CYCLES-1:0] plan_read_o,
    output logic [G-1:0][SLOT_CYCLES-1:0] active_busy_o,
    output start_t [G-1:0][SLOT_CYCLES-1:0] active_read_o,
    output logic [ADDR_W:0] reads_pending_o
);

  rsf_output_buffer_desc_plan #(
      .CFG     (CFG),
      .start_t (start_t),
      .TX_CELLS(TX_CELLS)
  ) u_plan (
      .*
  );

endmodule
