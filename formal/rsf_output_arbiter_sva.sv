// Output arbiter checks shared by the formal proofs and the arbiter testbench.
module rsf_output_arbiter_sva
  import rsf_pkg::*;
#(
    parameter  int unsigned K     = 4,
    localparam int unsigned PTR_W = $clog2(K)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic         [1:0] phase_i,
    input logic               eager_i,     // lane 0 request mode of this slot
    input logic               lane0_open_i,
    input rsf_req_msg_t       req_i      [LANES][K],
    input rsf_ack_msg_t       gnt_o      [LANES][K],
    input rsf_ack_msg_t       acc_i      [LANES][K],
    input rsf_ack_msg_t       cnf_o      [LANES][K],
    input logic         [PTR_W-1:0] grant_ptr_i
);

  // ---------------------------------------------------------------- MESSAGE VIEW
  logic [LANES-1:0][K-1:0] req_ok;
  logic [LANES-1:0][K-1:0] acc_ok;
  logic [LANES-1:0][K-1:0] granted;
  logic [LANES-1:0][K-1:0] confirmed;
  logic [LANES-1:0][K-1:0] msg_good;

  for (genvar l = 0; l < LANES; l++) begin : g_view
    for (genvar i = 0; i < K; i++) begin : g_im
      assign req_ok[l][i] = req_i[l][i].valid && !(^req_i[l][i]);
      assign acc_ok[l][i] = acc_i[l][i].valid && !(^acc_i[l][i]);
      assign granted[l][i] = gnt_o[l][i].valid;
      assign confirmed[l][i] = cnf_o[l][i].valid;
      assign msg_good[l][i] = !(^gnt_o[l][i]) && !(^cnf_o[l][i]);
    end
  end

  // ---------------------------------------------------------------- HISTORY
  // grant_q holds each lane's grant of this slot from phase 1 on. lane0_confirm_q holds whether
  // lane 0 confirmed in the slot before, whose target slot lane 1 serves in this one.
  logic [LANES-1:0][K-1:0] grant_q;
  logic lane0_confirm_q;
  logic [PTR_W-1:0] ptr_q;
  logic moved_q;
  logic [PTR_W-1:0] moved_to_q;

  function automatic logic [PTR_W-1:0] one_beyond(logic [K-1:0] onehot);
    logic [PTR_W-1:0] index;
    index = '0;
    for (int i = 0; i < K; i++) begin
      if (onehot[i]) index = (i == K - 1) ? '0 : PTR_W'(i + 1);
    end
    return index;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      grant_q         <= '0;
      lane0_confirm_q <= 1'b0;
      ptr_q           <= '0;
      moved_q         <= 1'b0;
      moved_to_q      <= '0;
    end else begin
      if (phase_i == 2'd1) grant_q <= granted;
      if (phase_i == 2'd3) lane0_confirm_q <= confirmed[0] != '0;
      ptr_q      <= grant_ptr_i;
      moved_q    <= confirmed[0] != '0;
      moved_to_q <= one_beyond(confirmed[0]);
    end
  end

  // ---------------------------------------------------------------- GRANTS AND CONFIRMS
  for (genvar l = 0; l < LANES; l++) begin : g_lane
    a_one_grant_per_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (granted[l] & (granted[l] - 1'b1)) == '0);

    a_one_confirm_per_lane :
    assert property (@(posedge clk_i) disable iff (!rst_ni) (confirmed[l] & (confirmed[l] - 1'b1)) == '0);

    a_grant_in_phase1 :
    assert property (@(posedge clk_i) disable iff (!rst_ni) granted[l] == '0 || phase_i == 2'd1);

    for (genvar i = 0; i < K; i++) begin : g_im
      a_grant_requested :
      assert property (@(posedge clk_i) disable iff (!rst_ni) !granted[l][i] || req_ok[l][i]);

      // A confirm goes only to the IM granted on that lane in this slot, and only when its
      // accept passed the parity check, so a corrupt accept never yields a confirm.
      a_confirm_accepted :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !confirmed[l][i] || phase_i == 2'd3 && grant_q[l][i] && acc_ok[l][i]);

      a_message_parity :
      assert property (@(posedge clk_i) disable iff (!rst_ni) msg_good[l][i]);
    end
  end

  // Lane 1 in slot S and lane 0 in slot S-1 serve the same target slot.
  a_one_im_per_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(phase_i == 2'd3 && confirmed[1] != '0 && lane0_confirm_q));

  c_lane1_confirm :
  cover property (@(posedge clk_i) disable iff (!rst_ni) confirmed[1] != '0);

  c_both_lanes_one_im :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      granted[0] != '0 && granted[0] == granted[1]);

  // The grant pointer moves only after a lane 0 confirm, to one beyond the confirmed IM.
  a_pointer_on_confirm :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      grant_ptr_i == (moved_q ? moved_to_q : ptr_q));

  // ---------------------------------------------------------------- ROUND-ROBIN BOUND
  // In threshold mode an IM that keeps requesting on lane 0 is granted within K open slots,
  // as long as every lane 0 grant of those slots is confirmed. A slot that breaks the
  // condition restarts the count.
  localparam int unsigned WAIT_W = $clog2(K + 1);

  logic [K-1:0][WAIT_W-1:0] waited_q;
  logic lane0_granted_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waited_q        <= '0;
      lane0_granted_q <= 1'b0;
    end else begin
      if (phase_i == 2'd1) lane0_granted_q <= granted[0] != '0;
      for (int i = 0; i < K; i++) begin
        if (phase_i == 2'd1 && lane0_open_i) begin
          if (eager_i || !req_ok[0][i] || granted[0][i]) begin
            waited_q[i] <= '0;
          end else if (32'(waited_q[i]) < K) begin
            waited_q[i] <= waited_q[i] + 1'b1;
          end
        end
        if (phase_i == 2'd3 && lane0_granted_q && confirmed[0] == '0) begin
          waited_q[i] <= '0;
        end
      end
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_wait
    int unsigned distance;

    assign distance = (i >= 32'(grant_ptr_i)) ? i - 32'(grant_ptr_i) : i + K - 32'(grant_ptr_i);

    c_longest_wait :
    cover property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[i]) == K - 1);

    a_granted_within_k :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(waited_q[i]) < K);

    // Each slot waited brings the pointer one IM closer, which is what bounds the wait.
    a_wait_closes_in :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        phase_i > 2'd1 || waited_q[i] == '0 || distance + 32'(waited_q[i]) < K);
  end

endmodule

bind rsf_output_arbiter rsf_output_arbiter_sva #(
    .K(K)
) u_output_arbiter_sva (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .phase_i     (phase_i),
    .eager_i     (cur_settings.eager),
    .lane0_open_i(lane_open[0]),
    .req_i       (req_i),
    .gnt_o       (gnt_o),
    .acc_i       (acc_i),
    .cnf_o       (cnf_o),
    .grant_ptr_i (grant_ptr)
);
