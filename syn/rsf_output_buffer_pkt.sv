// Output buffer of the packet build, as a top of its own for synthesis.
module rsf_output_buffer_pkt
  import rsf_pkg::*;
#(
    localparam rsf_cfg_t    CFG    = RSF_CFG_FULL,
    localparam int unsigned L      = CFG.modules + CFG.cms,
    localparam int unsigned N      = CFG.ports_per_module,
    localparam int unsigned ERR_W  = MAX_LINKS + 4,
    localparam int unsigned ADDR_W = $clog2(CFG.ob_cells)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic            [      MOD_W-1:0] om_index_i,
    input  rsf_ram_inject_t                   ram_inject_i,
    input  logic            [            1:0] phase_i,
    input  rsf_ctrl_t                         ctrl_i,
    input  rsf_link_beat_t                    link_i         [L],
    output logic            [NUM_CLASSES-1:0] xoff_o,
    output logic                              beat_valid_o   [N],
    input  logic                              beat_ready_i   [N],
    output logic            [     BEAT_W-1:0] beat_data_o    [N],
    output logic            [     SIDE_W-1:0] beat_side_o    [N],
    output logic                              beat_last_o    [N],
    output logic                              desc_valid_o   [N],
    input  logic                              desc_ready_i   [N],
    output rsf_pkt_desc_t                     desc_o         [N],
    input  logic                              read_valid_i   [N],
    output logic                              read_ready_o   [N],
    input  logic            [     ADDR_W-1:0] read_addr_i    [N],
    input  logic                              release_valid_i[N],
    output logic                              release_ready_o[N],
    input  logic            [     ADDR_W-1:0] release_addr_i [N],
    input  rsf_reg_req_t                      reg_req_i,
    output rsf_reg_rsp_t                      reg_rsp_o,
    output logic            [      ERR_W-1:0] err_o,
    output logic                              drained_o
);

  rsf_output_buffer #(
      .CFG   (CFG),
      .PACKET(1'b1)
  ) u_buffer (
      .*
  );

endmodule
