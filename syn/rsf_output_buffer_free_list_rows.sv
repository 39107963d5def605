// Row free list of one bank group as the output buffer sets it.
module rsf_output_buffer_free_list_rows
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG     = RSF_CFG_FULL,
    localparam int unsigned ITEMS   = CFG.ob_cells / CFG.ports_per_module,
    localparam int unsigned ITEM_W  = (ITEMS > 1) ? $clog2(ITEMS) : 1,
    localparam int unsigned COUNT_W = $clog2(ITEMS + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               push_i,
    input  logic [ ITEM_W-1:0] push_item_i,
    input  logic               pop_i,
    output logic               available_o,
    output logic [ ITEM_W-1:0] head_o,
    output logic [COUNT_W-1:0] count_o,
    output logic               parity_error_o
);

  rsf_output_buffer_free_list #(
      .ITEMS(ITEMS),
      .FIRST(0)
  ) u_free_list (
      .*
  );

endmodule
