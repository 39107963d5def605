// Output-buffer events: counter increments, error pulses and the register window.
module rsf_output_buffer_events
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned L         = CFG.modules + CFG.cms,
    localparam int unsigned N         = CFG.ports_per_module,
    localparam int unsigned G         = N,
    localparam int unsigned K         = CFG.modules,
    localparam int unsigned ERR_W     = MAX_LINKS + 4,
    localparam int unsigned GAP_W     = SEQ_W + $clog2(K + 1),
    localparam int unsigned REF_W     = $clog2(MAX_PORTS_PER_MODULE + 1)
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic     [      1:0]            phase_i,
    input  logic     [    G-1:0]            write_start_i,
    input  logic     [    G-1:0]            write_mcast_i,
    input  logic     [    G-1:0][REF_W-1:0] write_copies_i,
    input  logic     [    L-1:0]            good_i,
    input  logic     [    L-1:0]            placed_i,
    input  logic     [    L-1:0]            crc_drop_i,
    input  logic     [    L-1:0]            wrong_om_i,
    input  logic     [    L-1:0]            link_error_i,
    input  logic     [    N-1:0][      1:0] corrected_i,     // rows corrected, by port
    input  logic     [    N-1:0]            drop_i,          // cells dropped, by port
    input  logic                            parity_error_i,
    input  logic                            frozen_i,
    input  logic     [GAP_W-1:0]            gap_total_i,
    input  logic     [    K-1:0]            reordered_i,
    input  logic     [    K-1:0]            resync_i,
    input  logic     [     31:0]            free_rows_i,
    input  logic     [     31:0]            queued_i,
    input  logic     [     31:0]            xoff_i,
    input  logic     [     31:0]            accounted_i,
    input  logic     [     31:0]            transmit_i,
    input  reg_req_t                        reg_req_i,
    output reg_rsp_t                        reg_rsp_o,
    output logic     [ERR_W-1:0]            err_o
);

  // ---------------------------------------------------------------- INCREMENTS
  localparam int unsigned INC_W = GAP_W;

  typedef enum int unsigned {
    CNT_WRITTEN         = 0,
    CNT_WRONG_OM        = 1,
    CNT_PLACEMENT       = 2,
    CNT_CORRECTED       = 3,
    CNT_ECC_DROP        = 4,
    CNT_PARITY          = 5,
    CNT_MCAST_CELLS     = 6,
    CNT_MCAST_COPIES    = 7,
    CNT_MCAST_LOST      = 8,
    CNT_MCAST_REORDERED = 9,
    CNT_MCAST_RESYNCS   = 10
  } counter_e;

  localparam int unsigned FIRST_COUNTERS = 6;
  localparam int unsigned GLOBAL_COUNTERS = 11;
  localparam int unsigned CRC_BASE = GLOBAL_COUNTERS;
  localparam int unsigned LINK_BASE = GLOBAL_COUNTERS + L;
  localparam int unsigned COUNTERS = GLOBAL_COUNTERS + 2 * L;

  logic [COUNTERS-1:0][INC_W-1:0] increment;
  logic window_start;
  logic [L-1:0] crc_event;
  logic fatal;

  assign window_start = phase_i == 2'd0;
  assign crc_event = window_start ? crc_drop_i : '0;
  assign fatal = parity_error_i && !frozen_i;

  always_comb begin
    increment = '0;
    increment[CNT_WRITTEN] = INC_W'($countones(write_start_i));
    increment[CNT_WRONG_OM] = window_start ? INC_W'($countones(wrong_om_i)) : '0;
    increment[CNT_PLACEMENT] = window_start ? INC_W'($countones(good_i & ~placed_i)) : '0;
    for (int p = 0; p < N; p++) increment[CNT_CORRECTED] += INC_W'(corrected_i[p]);
    increment[CNT_ECC_DROP] = INC_W'($countones(drop_i));
    increment[CNT_PARITY]   = INC_W'(fatal);
    for (int g = 0; g < G; g++) begin
      if (write_start_i[g] && write_mcast_i[g]) begin
        increment[CNT_MCAST_CELLS] += INC_W'(1);
        increment[CNT_MCAST_COPIES] += INC_W'(write_copies_i[g]);
      end
    end
    increment[CNT_MCAST_LOST] = gap_total_i;
    increment[CNT_MCAST_REORDERED] = INC_W'($countones(reordered_i));
    increment[CNT_MCAST_RESYNCS] = INC_W'($countones(resync_i));
    for (int l = 0; l < L; l++) begin
      increment[CRC_BASE+l]  = INC_W'(crc_event[l]);
      increment[LINK_BASE+l] = INC_W'(link_error_i[l]);
    end
  end

  // ---------------------------------------------------------------- ERROR PULSES
  // Link bits, then ECC corrected, ECC uncorrectable, fatal and a message bit that the buffer
  // leaves zero.
  localparam int unsigned ERR_CORRECTED = MAX_LINKS;
  localparam int unsigned ERR_UNCORRECTABLE = MAX_LINKS + 1;
  localparam int unsigned ERR_FATAL = MAX_LINKS + 2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_o <= '0;
    end else begin
      err_o                    <= '0;
      err_o[L-1:0]             <= crc_event | link_error_i;
      err_o[ERR_CORRECTED]     <= increment[CNT_CORRECTED] != '0;
      err_o[ERR_UNCORRECTABLE] <= drop_i != '0;
      err_o[ERR_FATAL]         <= fatal;
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  rsf_output_buffer_regs #(
      .CFG            (CFG),
      .reg_req_t      (reg_req_t),
      .reg_rsp_t      (reg_rsp_t),
      .INC_W          (INC_W),
      .FIRST_COUNTERS (FIRST_COUNTERS),
      .GLOBAL_COUNTERS(GLOBAL_COUNTERS)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .increment_i(increment),
      .free_rows_i(free_rows_i),
      .queued_i   (queued_i),
      .xoff_i     (xoff_i),
      .accounted_i(accounted_i),
      .transmit_i (transmit_i),
      .reg_req_i  (reg_req_i),
      .reg_rsp_o  (reg_rsp_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_response_timing :
  assert property (reg_req_i.valid |=> reg_rsp_o.ready);
  a_copies_with_cells :
  assert property (32'(increment[CNT_MCAST_COPIES]) <= N * 32'(increment[CNT_MCAST_CELLS]));
  a_link_pulse :
  assert property (|(crc_event | link_error_i) |=> |err_o[L-1:0]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
