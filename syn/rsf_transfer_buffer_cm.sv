// Transmit buffer of a central-module link as the transfer stage sets it.
module rsf_transfer_buffer_cm
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG    = RSF_CFG_FULL,
    localparam int unsigned N      = CFG.ports_per_module,
    localparam int unsigned HEAD_W = $bits(rsf_cell_meta_t) - MAX_PORTS,
    localparam int unsigned SLOTS  = 2
) (
    input  logic                                               clk_i,
    input  logic                                               slot_i,
    input  logic [     N-1:0][BANKS_PER_GROUP-1:0]             pick_i,
    input  logic [ SLOTS-1:0][BANKS_PER_GROUP-1:0]             load_i,
    input  logic [     N-1:0][BANKS_PER_GROUP-1:0][BEAT_W-1:0] data_i,
    input  logic [     N-1:0][         HEAD_W-1:0]             head_i,
    input  logic [     N-1:0][              N-1:0]             ports_i,
    output logic [ BEATS-1:1][         BEAT_W-1:0]             current_o,
    output logic [BEAT_W-1:0]                                  next_first_o,
    output logic [HEAD_W-1:0]                                  next_head_o,
    output logic [     N-1:0]                                  next_ports_o
);

  rsf_transfer_buffer #(
      .GROUPS(N),
      .HEAD_W(HEAD_W),
      .PORTS (N),
      .DIRECT(1'b0)
  ) u_buffer (
      .*
  );

endmodule
