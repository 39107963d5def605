// Link error rate: errored slots per link in a window, and the trips that leave service.
module rsf_fault_link_rate
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG          = RSF_CFG_FULL,
    localparam int unsigned K            = CFG.modules,
    localparam int unsigned C            = CFG.cms,
    localparam int unsigned SOURCES      = 2 * K + C,
    localparam int unsigned LINK_COUNT_W = 8
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  logic                                     slot_end_i,
    input  logic                                     window_write_i,
    input  logic                                     limit_write_i,
    // Only the low half of a write is a window or a threshold.
    // verilator lint_off UNUSEDSIGNAL
    input  logic [            31:0]                  wdata_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic [   MAX_LINKS-1:0]                  link_err_i    [SOURCES],
    output logic [   MAX_LINKS-1:0]                  link_new_o    [SOURCES],
    output logic [            15:0]                  window_o,
    output logic [LINK_COUNT_W-1:0]                  threshold_o,
    output logic [ MAX_MODULES-1:0][MAX_MODULES-1:0] trip_direct_o,
    output logic [     MAX_CMS-1:0]                  trip_cm_o
);

  localparam logic [15:0] WINDOW_RESET = 16'd256;
  localparam logic [LINK_COUNT_W-1:0] THRESHOLD_RESET = LINK_COUNT_W'(4);

  // ---------------------------------------------------------------- WINDOW
  logic [15:0] window_q;
  logic [LINK_COUNT_W-1:0] threshold_q;
  logic [15:0] window_slots_q;
  logic window_restart;
  logic window_end;

  // Writing the window or the threshold starts a new window with every count at zero.
  assign window_restart = window_write_i || limit_write_i;
  assign window_end = slot_end_i && window_q != '0 && (window_slots_q + 1'b1) >= window_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q <= WINDOW_RESET;
      threshold_q <= THRESHOLD_RESET;
      window_slots_q <= '0;
    end else begin
      if (window_write_i) begin
        window_q <= wdata_i[15:0];
      end
      if (limit_write_i) begin
        threshold_q <= wdata_i[LINK_COUNT_W-1:0];
      end
      if (window_restart || window_end) begin
        window_slots_q <= '0;
      end else if (slot_end_i) begin
        window_slots_q <= window_slots_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- LINK COUNTERS
  // A link counts errored slots, so a unit that flags every beat of a slot counts once.
  logic [MAX_LINKS-1:0] link_seen_q[SOURCES];
  logic [MAX_LINKS-1:0] link_trip[SOURCES];
  logic [LINK_COUNT_W-1:0] link_count_q[SOURCES][MAX_LINKS];

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    logic [MAX_LINKS-1:0] link_err;
    logic [MAX_LINKS-1:0] errored;

    assign link_err = link_err_i[source];
    assign errored = link_err | link_seen_q[source];
    assign link_new_o[source] = link_err & ~link_seen_q[source];

    for (genvar link = 0; link < MAX_LINKS; link++) begin : g_link
      logic [LINK_COUNT_W:0] sum;

      assign sum = {1'b0, link_count_q[source][link]} + (LINK_COUNT_W + 1)'(errored[link]);
      assign link_trip[source][link] = slot_end_i && !window_restart && errored[link] &&
          threshold_q != '0 && sum == {1'b0, threshold_q};

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          link_count_q[source][link] <= '0;
        end else if (window_restart || window_end) begin
          link_count_q[source][link] <= '0;
        end else if (slot_end_i && errored[link] && !sum[LINK_COUNT_W]) begin
          link_count_q[source][link] <= sum[LINK_COUNT_W-1:0];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        link_seen_q[source] <= '0;
      end else if (slot_end_i || window_restart) begin
        link_seen_q[source] <= '0;
      end else begin
        link_seen_q[source] <= errored;
      end
    end
  end

  // ---------------------------------------------------------------- TRIP TARGETS
  // OM links below K are direct links from IM link. OM link K + c and every input of CM c trip
  // CM c.

  always_comb begin
    trip_direct_o = '0;
    trip_cm_o = '0;
    for (int unsigned om = 0; om < K; om++) begin
      for (int unsigned im = 0; im < K; im++) begin
        trip_direct_o[im][om] = link_trip[K+om][im];
      end
      for (int unsigned cm = 0; cm < C; cm++) begin
        trip_cm_o[cm] |= link_trip[K+om][K+cm];
      end
    end
    for (int unsigned cm = 0; cm < C; cm++) begin
      trip_cm_o[cm] |= |link_trip[2*K+cm];
    end
  end

  assign window_o = window_q;
  assign threshold_o = threshold_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_trip_at_slot_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trip_cm_o != '0 || trip_direct_o != '0) |-> slot_end_i);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
