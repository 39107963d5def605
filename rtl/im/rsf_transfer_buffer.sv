// Two transmit buffers of one transfer link, loaded from the bank rows of every group.
module rsf_transfer_buffer
  import rsf_pkg::*;
#(
    parameter  int unsigned GROUPS = 8,
    parameter  int unsigned HEAD_W = 24,
    parameter  int unsigned PORTS  = 8,
    parameter  bit          DIRECT = 1'b1,  // keeps the port bits of its OM for multicast copies
    localparam int unsigned SLOTS  = 2
) (
    input  logic                                                         clk_i,
    input  logic                                                         slot_i,   // slot on the links
    input  logic [ GROUPS-1:0][BANKS_PER_GROUP-1:0]                      pick_i,   // row is for this link
    input  logic [  SLOTS-1:0][BANKS_PER_GROUP-1:0]                      load_i,
    input  logic [ GROUPS-1:0][BANKS_PER_GROUP-1:0][     BEAT_W-1:0]     data_i,
    input  logic [ GROUPS-1:0][         HEAD_W-1:0]                      head_i,   // bank 0 side
    input  logic [ GROUPS-1:0][          PORTS-1:0]                      ports_i,  // bank 1 side
    output logic [  BEATS-1:1][         BEAT_W-1:0]                      current_o,  // beats 1 to 3
    output logic [ BEAT_W-1:0]                                           next_first_o,
    output logic [ HEAD_W-1:0]                                           next_head_o,
    output logic [  PORTS-1:0]                                           next_ports_o
);

  // MERGE
  // At most one group returns a row for a beat of this link in a cycle.
  logic [BEATS-1:0][BEAT_W-1:0] merged_data;
  logic [HEAD_W-1:0] merged_head;
  logic [PORTS-1:0] merged_ports;

  always_comb begin
    merged_data  = '0;
    merged_head  = '0;
    merged_ports = '0;
    for (int unsigned group = 0; group < GROUPS; group++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        merged_data[bank] |= {BEAT_W{pick_i[group][bank]}} & data_i[group][bank];
      end
      merged_head  |= {HEAD_W{pick_i[group][0]}} & head_i[group];
      merged_ports |= {PORTS{pick_i[group][1]}} & ports_i[group];
    end
  end

  // STORAGE
  logic [BEAT_W-1:0] data_q[SLOTS][BEATS];
  logic [HEAD_W-1:0] head_q[SLOTS];

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        if (load_i[slot][bank]) begin
          data_q[slot][bank] <= merged_data[bank];
        end
      end
      if (load_i[slot][0]) begin
        head_q[slot] <= merged_head;
      end
    end
  end

  if (DIRECT) begin : g_ports
    logic [PORTS-1:0] ports_q[SLOTS];

    always_ff @(posedge clk_i) begin
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        if (load_i[slot][1]) begin
          ports_q[slot] <= merged_ports;
        end
      end
    end

    assign next_ports_o = slot_i ? ports_q[0] : ports_q[1];
  end else begin : g_no_ports
    logic unused_ports;

    assign unused_ports = ^merged_ports;
    assign next_ports_o = '0;
  end

  // SLOT VIEWS
  // Both slots are read through a select on constant indices. Indexing the buffers by the slot
  // parity made the synthesis frontend select a whole slot for each read.
  always_comb begin
    for (int unsigned beat = 1; beat < BEATS; beat++) begin
      current_o[beat] = slot_i ? data_q[1][beat] : data_q[0][beat];
    end
    next_first_o = slot_i ? data_q[0][0] : data_q[1][0];
    next_head_o  = slot_i ? head_q[0] : head_q[1];
  end

endmodule
