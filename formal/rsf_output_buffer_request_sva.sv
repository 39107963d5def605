// Head requests of the output buffer read plan, for the formal proof and the output buffer
// testbenches.
module rsf_output_buffer_request_sva
  import rsf_pkg::*;
#(
    parameter int unsigned N      = 4,
    parameter int unsigned ADDR_W = 5
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [  1:0]                              phase_i,
    input logic                                      frozen_i,
    input logic [N-1:0][NUM_CLASSES-1:0]             head_ready_i,
    input logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr_i,
    input logic [N-1:0]                              request_i,
    input logic [N-1:0]                              request_cls_i,
    input logic [N-1:0][     ADDR_W-1:0]             request_addr_i
);

  // A request latched in phase 0 still names the head of its queue in phase 1, when the head
  // is dequeued.
  for (genvar p = 0; p < N; p++) begin : g_port
    a_request_head :
    assert property (@(posedge clk_i) disable iff (!rst_ni || frozen_i)
        phase_i != 2'd1 || !request_i[p] || head_ready_i[p][request_cls_i[p]]
        && head_addr_i[p][request_cls_i[p]] == request_addr_i[p]);
  end

endmodule

bind rsf_output_buffer_read_plan rsf_output_buffer_request_sva #(
    .N     (N),
    .ADDR_W(ADDR_W)
) u_request_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase_i),
    .frozen_i      (frozen_i),
    .head_ready_i  (head_ready_i),
    .head_addr_i   (head_addr_i),
    .request_i     (request_q),
    .request_cls_i (request_cls_q),
    .request_addr_i(request_addr_q)
);

bind rsf_output_buffer_desc rsf_output_buffer_request_sva #(
    .N     (N),
    .ADDR_W(ADDR_W)
) u_request_sva (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .phase_i       (phase_i),
    .frozen_i      (frozen_i),
    .head_ready_i  (head_ready_i),
    .head_addr_i   (head_addr_i),
    .request_i     (request_q),
    .request_cls_i (request_cls_q),
    .request_addr_i(request_addr_q)
);
