// Gate-level check of the control network netlist at the layout size, started from X.
`timescale 1ns / 1ps
module tb_gate_control_network;

  localparam int K = 4;
  localparam int LANES = 2;
  localparam int CLASSES = 2;
  localparam int REQ_W = 5;
  localparam int ACK_W = 2;
  localparam int XOFF_W = CLASSES + 1;
  localparam int WIRES = K * LANES * K;
  localparam int CYCLES = 400;

  // Injection target of the test: request wire of IM 2 to OM 3 on lane 1, two messages.
  localparam int TARGET_IM = 2;
  localparam int TARGET_OM = 3;
  localparam int TARGET_LANE = 1;
  localparam int TARGET_COUNT = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [WIRES*REQ_W-1:0] im_req = '0, om_req;
  logic [WIRES*ACK_W-1:0] om_gnt = '0, im_gnt;
  logic [WIRES*ACK_W-1:0] im_acc = '0, om_acc;
  logic [WIRES*ACK_W-1:0] om_cnf = '0, im_cnf;
  logic [K*CLASSES-1:0] om_xoff = '0;
  logic [K*K*XOFF_W-1:0] im_xoff;
  logic [26:0] inject = '0;
  logic [49:0] reg_req = '0;
  logic [33:0] reg_rsp;

  rsf_control_network dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .im_req_i (im_req),
      .om_req_o (om_req),
      .om_gnt_i (om_gnt),
      .im_gnt_o (im_gnt),
      .im_acc_i (im_acc),
      .om_acc_o (om_acc),
      .om_cnf_i (om_cnf),
      .im_cnf_o (im_cnf),
      .om_xoff_i(om_xoff),
      .im_xoff_o(im_xoff),
      .inject_i (inject),
      .reg_req_i(reg_req),
      .reg_rsp_o(reg_rsp)
  );

  always #1.1 clk = ~clk;

  // FLAT PORT LAYOUT
  // Unpacked port arrays are flattened with element [0][0][0] in the top bits.
  function automatic int wire_index(int outer, int lane, int inner);
    return WIRES - 1 - ((outer * LANES + lane) * K + inner);
  endfunction

  int errors = 0;
  int checks = 0;

  task automatic expect_equal(string what, logic [63:0] actual, logic [63:0] expected);
    checks++;
    if (actual !== expected) begin
      errors++;
      if (errors <= 10) $display("FAIL %0t %s: got %h, expected %h", $time, what, actual, expected);
    end
  endtask

  task automatic expect_known;
    checks++;
    if ((^{om_req, im_gnt, om_acc, im_cnf, im_xoff, reg_rsp}) === 1'bx) begin
      errors++;
      if (errors <= 10) $display("FAIL %0t outputs not known after reset", $time);
    end
  endtask

  // STIMULUS AND CHECK
  logic [WIRES*REQ_W-1:0] req_sent;
  logic [WIRES*ACK_W-1:0] gnt_sent, acc_sent, cnf_sent;
  logic [K*CLASSES-1:0] xoff_sent;
  int remaining = 0;
  int flipped = 0;
  bit flip_now;

  task automatic send_random(bit hit_target);
    for (int w = 0; w < WIRES; w++) begin
      im_req[w*REQ_W+:REQ_W] = REQ_W'($urandom);
      om_gnt[w*ACK_W+:ACK_W] = ACK_W'($urandom);
      im_acc[w*ACK_W+:ACK_W] = ACK_W'($urandom);
      om_cnf[w*ACK_W+:ACK_W] = ACK_W'($urandom);
    end
    om_xoff = (K * CLASSES)'($urandom);
    if (hit_target) im_req[wire_index(TARGET_IM, TARGET_LANE, TARGET_OM)*REQ_W+REQ_W-1] = 1'b1;
    flip_now = remaining > 0 && im_req[wire_index(TARGET_IM, TARGET_LANE, TARGET_OM)*REQ_W+REQ_W-1];
    if (flip_now) remaining--;
    req_sent = im_req;
    gnt_sent = om_gnt;
    acc_sent = im_acc;
    cnf_sent = om_cnf;
    xoff_sent = om_xoff;
  endtask

  // Every hop is one register, and only the parity of the injected wire may change.
  task automatic check_hops;
    logic [REQ_W-1:0] req_expected;
    logic [CLASSES-1:0] xoff;
    for (int i = 0; i < K; i++) begin
      for (int j = 0; j < K; j++) begin
        for (int l = 0; l < LANES; l++) begin
          req_expected = req_sent[wire_index(i, l, j)*REQ_W+:REQ_W];
          if (flip_now && i == TARGET_IM && j == TARGET_OM && l == TARGET_LANE) begin
            req_expected[0] = ~req_expected[0];
            flipped++;
          end
          expect_equal("om_req_o", om_req[wire_index(j, l, i)*REQ_W+:REQ_W], req_expected);
          expect_equal("im_gnt_o", im_gnt[wire_index(i, l, j)*ACK_W+:ACK_W],
                       gnt_sent[wire_index(j, l, i)*ACK_W+:ACK_W]);
          expect_equal("om_acc_o", om_acc[wire_index(j, l, i)*ACK_W+:ACK_W],
                       acc_sent[wire_index(i, l, j)*ACK_W+:ACK_W]);
          expect_equal("im_cnf_o", im_cnf[wire_index(i, l, j)*ACK_W+:ACK_W],
                       cnf_sent[wire_index(j, l, i)*ACK_W+:ACK_W]);
        end
        xoff = xoff_sent[(K-1-j)*CLASSES+:CLASSES];
        expect_equal("im_xoff_o", im_xoff[(K*K-1-(i*K+j))*XOFF_W+:XOFF_W], {xoff, ^xoff});
      end
    end
  endtask

  task automatic register_read(logic [15:0] address, logic [31:0] expected);
    @(negedge clk);
    reg_req = {1'b1, 1'b0, address, 32'h0};
    @(negedge clk);
    reg_req = '0;
    expect_equal("reg_rsp_o", reg_rsp, {1'b1, 1'b0, expected});
  endtask

  initial begin
    // RESET FROM X
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) begin
      @(negedge clk);
      expect_known();
    end

    // TRAFFIC
    for (int n = 0; n < CYCLES; n++) begin
      send_random(1'b0);
      @(negedge clk);
      check_hops();
    end

    // INJECTION
    inject = {1'b1, 3'd1, 1'(TARGET_LANE), 3'(TARGET_IM), 3'(TARGET_OM), 16'(TARGET_COUNT)};
    im_req = '0;
    @(negedge clk);
    inject = '0;
    remaining = TARGET_COUNT;
    for (int n = 0; n < 8; n++) begin
      send_random(1'b1);
      @(negedge clk);
      check_hops();
    end
    expect_equal("flipped messages", 64'(flipped), 64'(TARGET_COUNT));
    im_req = '0;
    repeat (2) @(negedge clk);
    register_read(16'h0000, 32'(TARGET_COUNT));
    register_read(16'h0014, 32'h0);

    if (errors == 0) $display("gate: rsf_control_network passed %0d checks", checks);
    else $display("gate: rsf_control_network failed %0d of %0d checks", errors, checks);
    $finish;
  end

endmodule
