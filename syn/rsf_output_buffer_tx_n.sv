// Transmit FIFO of port RSF_INDEX of the output buffer, laid out as rsf_output_buffer_tx_1 to _3.
module `RSF_DESIGN_NAME
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    localparam int unsigned PORT     = `RSF_INDEX,
    localparam int unsigned TX_CELLS = 4,
    localparam int unsigned BANKS    = CFG.ports_per_module * BANKS_PER_GROUP,
    localparam int unsigned TX_W     = $clog2(TX_CELLS),
    localparam int unsigned LPORT_IW = $clog2(CFG.ports_per_module)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            reserve_i,
    output logic                            room_o,
    output logic [  TX_W-1:0]               reserve_slot_o,
    input  logic [ BANKS-1:0]               bank_valid_i,
    input  logic [ BANKS-1:0][LPORT_IW-1:0] bank_port_i,
    input  logic [ BANKS-1:0][    TX_W-1:0] bank_slot_i,
    input  logic [ ROW_W-1:0]               bank_word_i   [BANKS],
    output logic [       1:0]               corrected_o,
    output logic                            beat_valid_o,
    input  logic                            beat_ready_i,
    output logic [BEAT_W-1:0]               beat_data_o,
    output logic [SIDE_W-1:0]               beat_side_o,
    output logic                            beat_last_o,
    output logic                            drop_o,
    output logic [    TX_W:0]               cells_o
);

  if (PORT >= CFG.ports_per_module) begin : g_no_port
    $error("%m: port %0d is beyond the %0d ports of a module", PORT, CFG.ports_per_module);
  end

  rsf_output_buffer_tx #(
      .CFG     (CFG),
      .PORT    (PORT),
      .TX_CELLS(TX_CELLS)
  ) u_tx (
      .*
  );

endmodule
