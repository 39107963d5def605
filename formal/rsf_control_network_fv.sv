// Proof harness for the control network with arbitrary messages and error injection.
module rsf_control_network_fv
  import rsf_pkg::*;
(
    input logic                   clk_i,
    input logic                   rst_ni,
    input rsf_req_msg_t           im_req_i [4][LANES][4],
    input rsf_ack_msg_t           om_gnt_i [4][LANES][4],
    input rsf_ack_msg_t           im_acc_i [4][LANES][4],
    input rsf_ack_msg_t           om_cnf_i [4][LANES][4],
    input logic [NUM_CLASSES-1:0] om_xoff_i[4],
    input logic                   inject_load_i,
    input logic [2:0]             inject_kind_i,
    input logic                   inject_lane_i,
    input logic [MOD_W-1:0]       inject_im_i,
    input logic [MOD_W-1:0]       inject_om_i,
    input logic [15:0]            inject_count_i,
    input rsf_reg_req_t           reg_req_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: 4,
      cms: 3,
      ib_cells: 64,
      ob_cells: 32
  };
  localparam int unsigned K = CFG.modules;

  typedef struct packed {
    logic             load;
    logic [2:0]       kind;
    logic             lane;
    logic [MOD_W-1:0] im;
    logic [MOD_W-1:0] om;
    logic [15:0]      count;
  } inject_t;

  // Every run starts in reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // The arbiters send every message with good parity.
  for (genvar a = 0; a < K; a++) begin : g_a
    for (genvar l = 0; l < LANES; l++) begin : g_l
      for (genvar b = 0; b < K; b++) begin : g_b
        always_comb begin
          assume (!(^im_req_i[a][l][b]));
          assume (!(^om_gnt_i[a][l][b]));
          assume (!(^im_acc_i[a][l][b]));
          assume (!(^om_cnf_i[a][l][b]));
        end
      end
    end
  end

  rsf_req_msg_t om_req[K][LANES][K];
  rsf_ack_msg_t im_gnt[K][LANES][K];
  rsf_ack_msg_t om_acc[K][LANES][K];
  rsf_ack_msg_t im_cnf[K][LANES][K];
  rsf_xoff_msg_t im_xoff[K][K];
  rsf_reg_rsp_t unused_rsp;

  rsf_control_network #(
      .CFG     (CFG),
      .inject_t(inject_t)
  ) u_dut (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .im_req_i (im_req_i),
      .om_req_o (om_req),
      .om_gnt_i (om_gnt_i),
      .im_gnt_o (im_gnt),
      .im_acc_i (im_acc_i),
      .om_acc_o (om_acc),
      .om_cnf_i (om_cnf_i),
      .im_cnf_o (im_cnf),
      .om_xoff_i(om_xoff_i),
      .im_xoff_o(im_xoff),
      .inject_i ('{
          load: inject_load_i,
          kind: inject_kind_i,
          lane: inject_lane_i,
          im: inject_im_i,
          om: inject_om_i,
          count: inject_count_i
      }),
      .reg_req_i(reg_req_i),
      .reg_rsp_o(unused_rsp)
  );

endmodule
