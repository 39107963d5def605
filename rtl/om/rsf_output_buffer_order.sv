// Multicast stamp check of one direct link, per source port of its IM and class.
module rsf_output_buffer_order
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG      = RSF_CFG_FULL,
    localparam int unsigned N        = CFG.ports_per_module,
    localparam int unsigned LPORT_IW = $clog2(N)
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic     [      1:0] phase_i,
    input  logic                 check_i,       // good multicast cell in this write window
    input  rsf_tag_t             tag_i,         // its tag, held through the window
    output logic                 lost_o,        // one cycle, phase 2
    output logic     [SEQ_W-1:0] lost_count_o,
    output logic                 reordered_o,   // one cycle, phase 2
    output logic                 resync_o       // one cycle, phase 2
);

  localparam int unsigned CONTEXTS = N * NUM_CLASSES;
  localparam int unsigned CONTEXT_IW = $clog2(CONTEXTS);

  typedef struct packed {
    logic [EPOCH_W-1:0] epoch;
    logic [SEQ_W-1:0]   expected;
  } context_t;

  // ---------------------------------------------------------------- CONTEXT STORE
  // The context is read in phase 0 and written in phase 1, and the next cell of this link is
  // read in phase 0 of the next window, so no forwarding is needed.
  logic [CONTEXTS-1:0] valid_q;
  logic [CONTEXT_IW-1:0] index;
  logic read;
  logic write;
  logic checking_q;
  context_t stored;
  context_t updated;

  assign index = {tag_i.cls, tag_i.src_port[LPORT_IW-1:0]};
  assign read  = phase_i == 2'd0 && check_i;

  rsf_ram_1r1w #(
      .WIDTH($bits(context_t)),
      .DEPTH(CONTEXTS)
  ) u_contexts (
      .clk_i  (clk_i),
      .we_i   (write),
      .waddr_i(index),
      .wdata_i(updated),
      .re_i   (read),
      .raddr_i(index),
      .rdata_o(stored)
  );

  // ---------------------------------------------------------------- CHECK
  logic known;
  logic [SEQ_W-1:0] distance;
  logic behind;
  logic ahead;

  assign known = valid_q[index] && stored.epoch == tag_i.epoch;
  assign distance = tag_i.seq - stored.expected;
  assign behind = distance[SEQ_W-1];
  assign ahead = distance != '0 && !behind;

  // A late stamp leaves the context where it is.
  assign write = checking_q && !(known && behind);
  assign updated = '{epoch: tag_i.epoch, expected: tag_i.seq + 1'b1};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      checking_q   <= 1'b0;
      lost_o       <= 1'b0;
      lost_count_o <= '0;
      reordered_o  <= 1'b0;
      resync_o     <= 1'b0;
    end else begin
      checking_q   <= read;
      lost_o       <= checking_q && known && ahead;
      lost_count_o <= (checking_q && known && ahead) ? distance : '0;
      reordered_o  <= checking_q && known && behind;
      resync_o     <= checking_q && valid_q[index] && !known;
      if (write) begin
        valid_q[index] <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_check_in_phase_one :
  assert property (checking_q |-> phase_i == 2'd1);
  a_tag_held :
  assert property (read |=> $stable(tag_i));
  a_one_outcome :
  assert property ($onehot0({lost_o, reordered_o, resync_o}));
  a_lost_counted :
  assert property (lost_o |-> lost_count_o != '0 && !lost_count_o[SEQ_W-1]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
