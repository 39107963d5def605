// Output-buffer input stage: slot parity, the link blocks and their multicast order checks.
module rsf_output_buffer_input
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    localparam int unsigned L          = CFG.modules + CFG.cms,
    localparam int unsigned N          = CFG.ports_per_module,
    localparam int unsigned K          = CFG.modules,
    localparam int unsigned LINK_SLOTS = 2 ** LINK_W,
    localparam int unsigned GAP_W      = SEQ_W + $clog2(K + 1),
    localparam int unsigned REF_W      = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [MOD_W-1:0] om_index_i,
    input logic [1:0] phase_i,
    input rsf_link_beat_t link_i[L],
    output logic slot_parity_o,
    output logic [ROW_W-1:0] link_rows_o[LINK_SLOTS][2*BEATS],
    output logic [L-1:0] present_o,
    output logic [L-1:0] good_o,
    output logic [L-1:0] crc_drop_o,
    output logic [L-1:0] wrong_om_o,
    output logic [L-1:0] link_error_o,
    output logic links_idle_o,
    output logic [LINK_SLOTS-1:0] good_by_number_o,  // by link number
    output logic [LINK_SLOTS-1:0] cls_by_number_o,
    output logic [LINK_SLOTS-1:0] mcast_by_number_o,
    output logic [LINK_SLOTS-1:0][N-1:0] ports_by_number_o,
    output logic [LINK_SLOTS-1:0][REF_W-1:0] copies_by_number_o,
    output logic [K-1:0] reordered_o,
    output logic [K-1:0] resync_o,
    output logic [GAP_W-1:0] gap_total_o  // one cycle, phase 0
);

  // ---------------------------------------------------------------- SLOT PARITY
  logic slot_parity_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_parity_q <= 1'b0;
    end else if (phase_i == 2'd3) begin
      slot_parity_q <= !slot_parity_q;
    end
  end

  assign slot_parity_o = slot_parity_q;

  // ---------------------------------------------------------------- INPUT LINKS
  logic [ROW_W-1:0] link_rows[LINK_SLOTS][2*BEATS];  // rows of links past L stay zero
  logic [L-1:0] present;
  logic [L-1:0] good;
  rsf_tag_t link_tag[L];  // tag of the cell in its write window
  logic [L-1:0][REF_W-1:0] link_copies;
  logic [L-1:0][N-1:0] link_ports;
  logic [L-1:0] link_cls;
  logic [L-1:0] link_mcast;

  for (genvar l = 0; l < L; l++) begin : g_link
    rsf_output_buffer_link #(
        .CFG(CFG)
    ) u_link (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .om_index_i   (om_index_i),
        .link_index_i (LINK_W'(l)),
        .phase_i      (phase_i),
        .slot_parity_i(slot_parity_q),
        .link_i       (link_i[l]),
        .rows_o       (link_rows[l]),
        .present_o    (present[l]),
        .good_o       (good[l]),
        .crc_drop_o   (crc_drop_o[l]),
        .wrong_om_o   (wrong_om_o[l]),
        .link_error_o (link_error_o[l])
    );

    // The tag of the next write window is copied out of its buffer at the parity flip, because
    // a tag picked by slot parity in the window itself ran into the placement, queues and counts.
    // Beat 0 of that cell sits in the buffer of the coming parity through the whole window.
    rsf_tag_t window_tag;
    rsf_tag_t tag_q;
    logic [REF_W-1:0] copies_q;  // ports of the tag

    assign window_tag = link_rows[l][{!slot_parity_q, 2'd0}][BEAT_W+:SIDE_W];

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q    <= '0;
        copies_q <= '0;
      end else if (phase_i == 2'd3) begin
        tag_q    <= window_tag;
        copies_q <= REF_W'($countones(window_tag.dest_ports[N-1:0]));
      end
    end

    assign link_tag[l]    = tag_q;
    assign link_copies[l] = copies_q;
    assign link_cls[l]   = link_tag[l].cls;
    assign link_mcast[l] = link_tag[l].mcast;
    assign link_ports[l] = link_tag[l].dest_ports[N-1:0];
  end

  for (genvar l = L; l < LINK_SLOTS; l++) begin : g_no_link
    for (genvar r = 0; r < 2 * BEATS; r++) begin : g_row
      assign link_rows[l][r] = '0;
    end
  end

  always_comb begin
    for (int l = 0; l < LINK_SLOTS; l++) begin
      for (int r = 0; r < 2 * BEATS; r++) link_rows_o[l][r] = link_rows[l][r];
    end
  end

  assign present_o          = present;
  assign good_o             = good;
  assign good_by_number_o   = LINK_SLOTS'(good);
  assign cls_by_number_o    = LINK_SLOTS'(link_cls);
  assign mcast_by_number_o  = LINK_SLOTS'(link_mcast);
  assign ports_by_number_o  = (LINK_SLOTS * N)'(link_ports);
  assign copies_by_number_o = (LINK_SLOTS * REF_W)'(link_copies);

  always_comb begin
    links_idle_o = present == '0 && good == '0;
    for (int l = 0; l < L; l++) begin
      if (link_i[l].kind != LINK_IDLE) links_idle_o = 1'b0;
    end
  end

  // ---------------------------------------------------------------- MULTICAST ORDER
  // Copies come only on direct links, so each link checks the source ports of its own IM.
  logic [K-1:0] order_lost;
  logic [K-1:0][SEQ_W-1:0] order_lost_count;

  for (genvar l = 0; l < K; l++) begin : g_order
    rsf_output_buffer_order #(
        .CFG(CFG)
    ) u_order (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .phase_i     (phase_i),
        .check_i     (good[l] && link_mcast[l]),
        .tag_i       (link_tag[l]),
        .lost_o      (order_lost[l]),
        .lost_count_o(order_lost_count[l]),
        .reordered_o (reordered_o[l]),
        .resync_o    (resync_o[l])
    );
  end

  // The gaps of one slot are summed over two phases to keep each stage to two adders.
  localparam int unsigned PAIRS = (K + 1) / 2;

  logic [PAIRS-1:0][GAP_W-1:0] gap_pair_q;
  logic [GAP_W-1:0] gap_total_q;
  logic unused_order_lost;

  assign unused_order_lost = ^order_lost;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gap_pair_q  <= '0;
      gap_total_q <= '0;
    end else begin
      for (int pair = 0; pair < PAIRS; pair++) begin
        gap_pair_q[pair] <= GAP_W'(order_lost_count[2*pair])
            + ((2 * pair + 1 < K) ? GAP_W'(order_lost_count[2*pair+1]) : '0);
      end
      gap_total_q <= '0;
      if (phase_i == 2'd3) begin
        logic [GAP_W-1:0] total;
        total = '0;
        for (int pair = 0; pair < PAIRS; pair++) total += gap_pair_q[pair];
        gap_total_q <= total;
      end
    end
  end

  assign gap_total_o = gap_total_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // A link has at most one verdict, and the gap sum follows phase 3.
  a_one_verdict :
  assert property ((good & crc_drop_o) == '0 && (good & wrong_om_o) == '0
      && (crc_drop_o & wrong_om_o) == '0);
  a_gap_after_phase_three :
  assert property (gap_total_q != '0 |-> $past(phase_i) == 2'd3);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
