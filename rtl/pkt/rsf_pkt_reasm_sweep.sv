// Timeout sweep of reassembly: one context a slot, released and left dropping once it is too old.
module rsf_pkt_reasm_sweep
  import rsf_pkg::*;
  import rsf_pkt_reasm_pkg::*;
#(
    parameter rsf_cfg_t CFG       = RSF_CFG_FULL,
    parameter type      context_t = logic,
    parameter type      list_t    = logic
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input context_t context_rdata_i,
    input logic [CONTEXTS-1:0] context_valid_i,
    input logic [TIME_W-1:0] timeout_i,
    input logic [TIME_W-1:0] now_i,
    input logic desc_take_i,
    input logic [CONTEXT_INDEX_W-1:0] desc_context_i,
    output logic [CONTEXT_INDEX_W-1:0] sweep_index_o,
    output logic sweep_expire_o,  // phase 1
    output logic sweep_release_o,  // with the expiry, the context was open
    output list_t sweep_chain_o,
    output logic [PACKET_COUNT_W-1:0] sweep_count_o,
    output context_t sweep_dropping_o
);

  localparam int unsigned LIST_COUNT_W = $clog2(CFG.ob_cells) + 1;

  // SWEEP
  // Phase 3 reads one context a slot, phase 0 judges it, phase 1 releases the cells of an open
  // one and leaves it dropping, or clears a dropping one. A context that took a descriptor in the
  // same slot is left alone.
  logic [CONTEXT_INDEX_W-1:0] sweep_index_q;
  logic sweep_read_q;
  logic sweep_expire_q;
  logic sweep_release_q;
  list_t sweep_chain_q;
  logic [PACKET_COUNT_W-1:0] sweep_count_q;
  context_t sweep_context_q;
  context_t sweep_dropping;
  logic sweep_expired;
  logic [TIME_W-1:0] sweep_age;

  assign sweep_age = now_i - context_rdata_i.time_unit;
  assign sweep_expired = sweep_read_q && context_valid_i[sweep_index_q] && (timeout_i != '0)
      && (sweep_age > timeout_i) && !(desc_take_i && (desc_context_i == sweep_index_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_index_q <= '0;
      sweep_read_q <= 1'b0;
      sweep_expire_q <= 1'b0;
      sweep_release_q <= 1'b0;
      sweep_chain_q <= '0;
      sweep_count_q <= '0;
      sweep_context_q <= '0;
    end else begin
      sweep_read_q   <= phase_i == 2'd3;
      sweep_expire_q <= sweep_expired;
      if (sweep_read_q) begin
        sweep_release_q <= sweep_expired && (context_rdata_i.state == CONTEXT_OPEN);
        sweep_chain_q <= '{
            head: context_rdata_i.head,
            tail: context_rdata_i.tail,
            count: LIST_COUNT_W'(context_rdata_i.count)
        };
        sweep_count_q <= context_rdata_i.count;
        sweep_context_q <= context_rdata_i;
      end
      if (sweep_expire_q) begin
        sweep_release_q <= 1'b0;
      end
      if (phase_i == 2'd1) begin
        sweep_index_q <= sweep_index_q + 1'b1;
      end
    end
  end

  // A timed-out packet leaves its context dropping, so its late cells are released without a
  // second count.
  always_comb begin
    sweep_dropping = sweep_context_q;
    sweep_dropping.state = CONTEXT_DROP;
    sweep_dropping.time_unit = now_i;
  end

  assign sweep_index_o = sweep_index_q;
  assign sweep_expire_o = sweep_expire_q;
  assign sweep_release_o = sweep_release_q;
  assign sweep_chain_o = sweep_chain_q;
  assign sweep_count_o = sweep_count_q;
  assign sweep_dropping_o = sweep_dropping;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_expire_in_phase_1 :
  assert property (sweep_expire_q |-> phase_i == 2'd1);
  a_expire_valid_context :
  assert property (sweep_expire_q |-> context_valid_i[sweep_index_q]);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
