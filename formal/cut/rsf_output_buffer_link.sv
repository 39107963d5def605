// Cut point for the output buffer proof: arrivals, verdicts and tags follow the free link input.
module rsf_output_buffer_link
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic [             MOD_W-1:0] om_index_i,
    input  logic [            LINK_W-1:0] link_index_i,
    input  logic [                   1:0] phase_i,
    input  logic                          slot_parity_i,
    input  rsf_link_beat_t                link_i,
    output logic [ROW_W-1:0]               rows_o[2*BEATS],
    output logic                          present_o,
    output logic                          good_o,
    output logic                          crc_drop_o,
    output logic                          wrong_om_o,
    output logic                          link_error_o
);

  // Every row carries the beat and side of this cycle, so the tag read at any time is free.
  for (genvar r = 0; r < 2 * BEATS; r++) begin : g_row
    assign rows_o[r] = {ROW_CHECK_W'(0), link_i.side, link_i.data};
  end

  assign present_o    = link_i.kind[1];
  assign good_o       = link_i.kind[0];
  assign crc_drop_o   = link_i.data[0];
  assign wrong_om_o   = link_i.data[1];
  assign link_error_o = link_i.data[2];

endmodule
