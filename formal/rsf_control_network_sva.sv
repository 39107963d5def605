// Control network checks shared by the formal proofs and the arbiter testbench.
module rsf_control_network_sva
  import rsf_pkg::*;
#(
    parameter int unsigned K = 4
) (
    input logic          clk_i,
    input logic          rst_ni,
    input rsf_req_msg_t  im_req_i [K][LANES][K],
    input rsf_req_msg_t  om_req_o [K][LANES][K],
    input rsf_ack_msg_t  om_gnt_i [K][LANES][K],
    input rsf_ack_msg_t  im_gnt_o [K][LANES][K],
    input rsf_ack_msg_t  im_acc_i [K][LANES][K],
    input rsf_ack_msg_t  om_acc_o [K][LANES][K],
    input rsf_ack_msg_t  om_cnf_i [K][LANES][K],
    input rsf_ack_msg_t  im_cnf_o [K][LANES][K],
    input logic [NUM_CLASSES-1:0] om_xoff_i[K],
    input rsf_xoff_msg_t im_xoff_o[K][K]
);

  // ---------------------------------------------------------------- SENT MESSAGES
  rsf_req_msg_t req_q[K][LANES][K];
  rsf_ack_msg_t gnt_q[K][LANES][K];
  rsf_ack_msg_t acc_q[K][LANES][K];
  rsf_ack_msg_t cnf_q[K][LANES][K];
  logic [NUM_CLASSES-1:0] xoff_q[K];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int a = 0; a < K; a++) begin
        xoff_q[a] <= '0;
        for (int l = 0; l < LANES; l++) begin
          for (int b = 0; b < K; b++) begin
            req_q[a][l][b] <= '0;
            gnt_q[a][l][b] <= '0;
            acc_q[a][l][b] <= '0;
            cnf_q[a][l][b] <= '0;
          end
        end
      end
    end else begin
      xoff_q <= om_xoff_i;
      req_q  <= im_req_i;
      gnt_q  <= om_gnt_i;
      acc_q  <= im_acc_i;
      cnf_q  <= om_cnf_i;
    end
  end

  // ---------------------------------------------------------------- DELIVERY
  // A message that passes its parity check is exactly the one sent a cycle before, so a
  // corrupt message can never be taken for a grant, accept or confirm that was not sent.
  // Corruption hits one message at most in a cycle.
  int unsigned corrupt;

  always_comb begin
    corrupt = 0;
    for (int i = 0; i < K; i++) begin
      for (int j = 0; j < K; j++) begin
        corrupt += 32'(^im_xoff_o[i][j]);
        for (int l = 0; l < LANES; l++) begin
          corrupt += 32'(^om_req_o[j][l][i]) + 32'(^im_gnt_o[i][l][j]) + 32'(^om_acc_o[j][l][i])
              + 32'(^im_cnf_o[i][l][j]);
        end
      end
    end
  end

  a_one_corruption :
  assert property (@(posedge clk_i) disable iff (!rst_ni) corrupt <= 1);

  for (genvar i = 0; i < K; i++) begin : g_im
    for (genvar j = 0; j < K; j++) begin : g_om
      a_xoff_as_sent :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          ^im_xoff_o[i][j] || im_xoff_o[i][j].xoff == xoff_q[j]);

      for (genvar l = 0; l < LANES; l++) begin : g_lane
        a_request_as_sent :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ^om_req_o[j][l][i] || om_req_o[j][l][i] == req_q[i][l][j]);

        a_grant_as_sent :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ^im_gnt_o[i][l][j] || im_gnt_o[i][l][j] == gnt_q[j][l][i]);

        a_accept_as_sent :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ^om_acc_o[j][l][i] || om_acc_o[j][l][i] == acc_q[i][l][j]);

        a_confirm_as_sent :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ^im_cnf_o[i][l][j] || im_cnf_o[i][l][j] == cnf_q[j][l][i]);
      end
    end
  end

endmodule

bind rsf_control_network rsf_control_network_sva #(
    .K(K)
) u_control_network_sva (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .im_req_i (im_req_i),
    .om_req_o (om_req_o),
    .om_gnt_i (om_gnt_i),
    .im_gnt_o (im_gnt_o),
    .im_acc_i (im_acc_i),
    .om_acc_o (om_acc_o),
    .om_cnf_i (om_cnf_i),
    .im_cnf_o (im_cnf_o),
    .om_xoff_i(om_xoff_i),
    .im_xoff_o(im_xoff_o)
);
