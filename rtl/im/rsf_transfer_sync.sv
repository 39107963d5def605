// Sync markers of the transfer stage: pending, owed and quiet flows per OM and the marker pick.
module rsf_transfer_sync
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    localparam int unsigned N          = CFG.ports_per_module,
    localparam int unsigned K          = CFG.modules,
    localparam int unsigned C          = CFG.cms,
    localparam int unsigned LPORT_BITS = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned FLOW_W     = 2 * LPORT_BITS + 1,
    localparam int unsigned FLOWS      = 1 << FLOW_W
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic [      1:0]             phase_i,
    input  logic [    C-1:0]             cm_up_i,
    // flow events of the next slot
    input  logic [    K-1:0][ FLOWS-1:0] direct_clear_i,
    input  logic [FLOWS-1:0]             cm_write_i,
    input  logic [    K-1:0]             bulk_bank_i,
    input  logic [    K-1:0]             sync_send_i,
    // picked markers, registered
    output logic [    K-1:0][FLOW_W-1:0] sync_flow_o,
    output logic [    K-1:0]             sync_valid_o
);

  typedef logic [FLOW_W-1:0] flow_t;  // {source local port, destination local port, class}

  // PICK
  // The pick is registered every cycle. The owed flags and pointers change only at the end
  // of phase 3, so the registered pick is current when it is used in phase 3.
  logic [FLOWS-1:0] pending_q[K];
  logic [FLOWS-1:0] owed_q[K];
  flow_t [K-1:0] sync_pointer_q;
  flow_t [K-1:0] sync_flow_q;
  logic [K-1:0] sync_valid_q;
  flow_t [K-1:0] pick_flow;
  logic [K-1:0] pick_valid;

  for (genvar om = 0; om < K; om++) begin : g_sync_pick
    logic [FLOWS-1:0] pick_onehot;
    logic unused_pick;

    rsf_rr_pick #(
        .N(FLOWS)
    ) u_pick (
        .req_i   (owed_q[om]),
        .ptr_i   (sync_pointer_q[om]),
        .valid_o (pick_valid[om]),
        .index_o (pick_flow[om]),
        .onehot_o(pick_onehot)
    );

    assign unused_pick = ^pick_onehot;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_flow_q  <= '0;
      sync_valid_q <= '0;
    end else begin
      sync_flow_q  <= pick_flow;
      sync_valid_q <= pick_valid;
    end
  end

  // PENDING AND OWED FLOWS
  // A CM cell leaves its flow pending until a later cell of it goes on the direct link or its
  // marker is sent. A CM cell in the same slot as the direct one has the later stamp, so the
  // set wins over the clear. When a CM leaves service every pending flow is owed a marker, and
  // so is every flow with a CM cell in the next OWE_SLOTS slots, which covers the cells
  // already bound to that CM.
  // A flow that stays pending through a whole age period without another CM cell is owed a
  // marker too, so that the loss of its last cells on a CM that stays in service is counted.
  // The period is long because each marker takes an egress cell slot, and only flows slower
  // than one cell a period send them.
  localparam int unsigned OWE_SLOTS = 4;
  localparam int unsigned AGE_SLOTS = 1024;

  logic [C-1:0] cm_up_q;
  logic [$clog2(OWE_SLOTS+1)-1:0] owe_slots_q;
  logic [$clog2(AGE_SLOTS)-1:0] age_q;
  logic [FLOWS-1:0] quiet_q[K];  // pending with no CM cell since the period began
  logic [K-1:0][FLOWS-1:0] cm_set;
  logic [K-1:0][FLOWS-1:0] pending_next;
  logic cm_left;
  logic owing;
  logic age_end;

  assign cm_left = (cm_up_q & ~cm_up_i) != '0;
  assign owing   = cm_left || owe_slots_q != '0;
  assign age_end = age_q == '1;

  always_comb begin
    for (int unsigned om = 0; om < K; om++) begin
      cm_set[om] = {FLOWS{bulk_bank_i[om]}} & cm_write_i;
      pending_next[om] = (pending_q[om] & ~direct_clear_i[om]) | cm_set[om];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned om = 0; om < K; om++) begin
        pending_q[om] <= '0;
        owed_q[om] <= '0;
        quiet_q[om] <= '0;
      end
      sync_pointer_q <= '0;
      cm_up_q <= '0;
      owe_slots_q <= '0;
      age_q <= '0;
    end else if (phase_i == 2'd3) begin
      cm_up_q <= cm_up_i;
      age_q   <= age_q + 1'b1;
      if (cm_left) begin
        owe_slots_q <= ($bits(owe_slots_q))'(OWE_SLOTS);
      end else if (owe_slots_q != '0) begin
        owe_slots_q <= owe_slots_q - 1'b1;
      end
      for (int unsigned om = 0; om < K; om++) begin
        pending_q[om] <= pending_next[om];
        quiet_q[om] <= age_end ? pending_next[om] : quiet_q[om] & pending_next[om] & ~cm_set[om];
        owed_q[om] <= ((owed_q[om] | (cm_left ? pending_q[om] : '0)
            | (age_end ? quiet_q[om] & ~cm_set[om] : '0)) & ~direct_clear_i[om])
            | ({FLOWS{owing}} & cm_set[om]);
        if (sync_send_i[om]) begin
          sync_pointer_q[om] <= sync_flow_q[om] + 1'b1;
        end
      end
    end
  end

  assign sync_flow_o  = sync_flow_q;
  assign sync_valid_o = sync_valid_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar om = 0; om < K; om++) begin : g_checks
    a_marker_owed :
    assert property (phase_i == 2'd3 && sync_send_i[om] |-> owed_q[om][sync_flow_q[om]]);
    a_owed_cleared :
    assert property (phase_i == 2'd3 && sync_send_i[om] && !cm_set[om][sync_flow_q[om]]
        |=> !owed_q[om][$past(
        sync_flow_q[om]
    )]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
