// Per-port transmit FIFO that the buffer reads ahead into, feeding one egress port.
module rsf_output_buffer_tx
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    parameter  int unsigned PORT     = 0,                                       // local port
    parameter  int unsigned TX_CELLS = 4,
    localparam int unsigned BANKS    = CFG.ports_per_module * BANKS_PER_GROUP,
    localparam int unsigned TX_W     = $clog2(TX_CELLS),
    localparam int unsigned LPORT_IW = $clog2(CFG.ports_per_module)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic reserve_i,
    output logic room_o,
    output logic [TX_W-1:0] reserve_slot_o,
    input logic [BANKS-1:0] bank_valid_i,  // accesses, bank b of group g at g*4 + b
    input logic [BANKS-1:0][LPORT_IW-1:0] bank_port_i,
    input logic [BANKS-1:0][TX_W-1:0] bank_slot_i,
    input logic [ROW_W-1:0] bank_word_i[BANKS],  // a cycle after the access
    output logic [1:0] corrected_o,
    output logic beat_valid_o,
    input logic beat_ready_i,
    output logic [BEAT_W-1:0] beat_data_o,
    output logic [SIDE_W-1:0] beat_side_o,
    output logic beat_last_o,
    output logic drop_o,
    output logic [TX_W:0] cells_o
);

  // Kept as its own model class so the simulator builds it once for all instances.
  /* verilator no_inline_module */

  typedef enum logic [1:0] {
    SLOT_FREE,
    SLOT_RESERVED,
    SLOT_READY,
    SLOT_DROP
  } slot_state_e;

  localparam logic [1:0] LAST_BEAT = 2'(BEATS - 1);

  // ---------------------------------------------------------------- STATE
  slot_state_e [TX_CELLS-1:0] state_q;
  logic [TX_CELLS-1:0] bad_q;  // an uncorrectable row seen in this cell
  logic [ROW_DATA_W-1:0] store_q[TX_CELLS][BEATS];
  logic [TX_W-1:0] reserve_q;
  logic [TX_W-1:0] send_q;
  logic [1:0] beat_q;
  logic [TX_W:0] cells_q;

  logic sending;
  logic drop_head;
  logic release_head;

  // A cell whose last beat leaves in this cycle already makes room.
  assign room_o = state_q[reserve_q] == SLOT_FREE || (release_head && send_q == reserve_q);
  assign reserve_slot_o = reserve_q;
  assign beat_valid_o = state_q[send_q] == SLOT_READY;
  assign sending = beat_valid_o && beat_ready_i;
  assign drop_head = state_q[send_q] == SLOT_DROP;
  assign release_head = drop_head || (sending && beat_q == LAST_BEAT);
  assign beat_last_o = beat_q == LAST_BEAT;
  assign drop_o = drop_head;
  assign cells_o = cells_q;

  // ---------------------------------------------------------------- LANES
  // Two reads of one port can overlap by up to three cycles, so a cycle can bring two beats. A
  // port starts at most one read a slot, so the overlapping reads started in different cycles
  // and bring different beats. There is one lane per beat, which only selects among the groups,
  // and each stored beat has a single lane. The lanes are picked from the bank accesses and
  // registered, so the words they select come out of the banks a cycle later through a one-hot
  // AND-OR, and the pick stays off the decoder path.
  localparam int unsigned G = CFG.ports_per_module;
  localparam int unsigned BEAT_LANES = BANKS_PER_GROUP;

  logic [BANKS-1:0] mine;
  logic [BEAT_LANES-1:0][G-1:0] pick_select;
  logic [BEAT_LANES-1:0][TX_W-1:0] pick_slot;
  logic [BEAT_LANES-1:0] lane_valid_q;
  logic [BEAT_LANES-1:0][G-1:0] lane_select_q;
  logic [BEAT_LANES-1:0][TX_W-1:0] lane_slot_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_mine
    assign mine[b] = bank_valid_i[b] && 32'(bank_port_i[b]) == PORT;
  end

  always_comb begin
    for (int beat = 0; beat < BEAT_LANES; beat++) begin
      pick_slot[beat] = '0;
      for (int g = 0; g < G; g++) begin
        pick_select[beat][g] = mine[g*BANKS_PER_GROUP+beat];
        if (pick_select[beat][g]) pick_slot[beat] |= bank_slot_i[g*BANKS_PER_GROUP+beat];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q  <= '0;
      lane_select_q <= '0;
      lane_slot_q   <= '0;
    end else begin
      for (int beat = 0; beat < BEAT_LANES; beat++) begin
        lane_valid_q[beat] <= pick_select[beat] != '0;
      end
      lane_select_q <= pick_select;
      lane_slot_q   <= pick_slot;
    end
  end

  // ---------------------------------------------------------------- DECODE
  // The single-error flags are registered before they are counted, because the decoder and the
  // count do not fit into one cycle behind the bank read.
  logic [BEAT_LANES-1:0][ROW_DATA_W-1:0] lane_row;
  logic [BEAT_LANES-1:0] lane_single;
  logic [BEAT_LANES-1:0] lane_double;
  logic [BEAT_LANES-1:0] corrected_q;

  for (genvar beat = 0; beat < BEAT_LANES; beat++) begin : g_lane
    logic [ROW_W-1:0] word;

    always_comb begin
      word = '0;
      for (int g = 0; g < G; g++) begin
        word |= bank_word_i[g*BANKS_PER_GROUP+beat] & {ROW_W{lane_select_q[beat][g]}};
      end
    end

    rsf_secded_dec #(
        .DATA_W(ROW_DATA_W)
    ) u_decode (
        .data_i  (word[ROW_DATA_W-1:0]),
        .check_i (word[ROW_W-1:ROW_DATA_W]),
        .data_o  (lane_row[beat]),
        .single_o(lane_single[beat]),
        .double_o(lane_double[beat])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
    end else begin
      corrected_q <= lane_valid_q & lane_single;
    end
  end

  // At most two lanes carry a beat, so the sum fits.
  always_comb begin
    corrected_o = '0;
    for (int beat = 0; beat < BEAT_LANES; beat++) corrected_o += 2'(corrected_q[beat]);
  end

  // ---------------------------------------------------------------- STORE
  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < TX_CELLS; slot++) begin
      for (int beat = 0; beat < BEAT_LANES; beat++) begin
        if (lane_valid_q[beat] && 32'(lane_slot_q[beat]) == slot) begin
          store_q[slot][beat] <= lane_row[beat];
        end
      end
    end
  end

  // ---------------------------------------------------------------- OUTPUT BEAT
  // The beat at the port is picked a cycle ahead with the next head and beat, so the data and
  // side leave a flop. A lane that writes the picked beat in this cycle is taken directly,
  // because the store only holds it from the next cycle on.
  logic [TX_W-1:0] send_next;
  logic [1:0] beat_next;
  logic [ROW_DATA_W-1:0] out_q;

  assign send_next = release_head ? send_q + 1'b1 : send_q;
  assign beat_next = sending ? beat_q + 1'b1 : beat_q;

  always_ff @(posedge clk_i) begin
    if (lane_valid_q[beat_next] && lane_slot_q[beat_next] == send_next) begin
      out_q <= lane_row[beat_next];
    end else begin
      out_q <= store_q[send_next][beat_next];
    end
  end

  assign beat_data_o = out_q[BEAT_W-1:0];
  assign beat_side_o = out_q[BEAT_W+:SIDE_W];

  // ---------------------------------------------------------------- CONTROL
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= {TX_CELLS{SLOT_FREE}};
      bad_q     <= '0;
      reserve_q <= '0;
      send_q    <= '0;
      beat_q    <= '0;
      cells_q   <= '0;
    end else begin
      for (int beat = 0; beat < BEAT_LANES; beat++) begin
        if (lane_valid_q[beat]) begin
          logic [TX_W-1:0] slot;
          slot = lane_slot_q[beat];
          if (lane_double[beat]) begin
            bad_q[slot] <= 1'b1;
          end
          // Beat 3 is the last of a read, so it settles the cell.
          if (2'(beat) == LAST_BEAT) begin
            state_q[slot] <= (bad_q[slot] || lane_double[beat]) ? SLOT_DROP : SLOT_READY;
          end
        end
      end
      if (sending) begin
        beat_q <= beat_q + 1'b1;
      end
      if (release_head) begin
        state_q[send_q] <= SLOT_FREE;
        send_q          <= send_q + 1'b1;
      end
      if (reserve_i) begin
        state_q[reserve_q] <= SLOT_RESERVED;
        bad_q[reserve_q]   <= 1'b0;
        reserve_q          <= reserve_q + 1'b1;
      end
      cells_q <= cells_q + (TX_W + 1)'(reserve_i) - (TX_W + 1)'(release_head);
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_reserve_with_room :
  assert property (reserve_i |-> room_o);
  a_cells_bound :
  assert property (32'(cells_q) <= TX_CELLS);
  for (genvar beat = 0; beat < BEAT_LANES; beat++) begin : g_lane_checks
    a_beat_to_reserved :
    assert property (lane_valid_q[beat] |-> state_q[lane_slot_q[beat]] == SLOT_RESERVED);
    a_one_bank_a_lane :
    assert property ($onehot0(pick_select[beat]));
  end
  a_two_beats_at_most :
  assert property ($countones(mine) <= 2);
  a_two_lanes_at_most :
  assert property ($countones(lane_valid_q) <= 2);
  a_beat_from_store :
  assert property (out_q == store_q[send_q][beat_q]);
  a_beat_held :
  assert property (beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      beat_data_o
  ) && $stable(
      beat_last_o
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
