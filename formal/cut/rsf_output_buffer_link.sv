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

  // ---------------------------------------------------------------- ROWS
  // Rows are written on the schedule of the real block, each with a free beat, so a tag stays in
  // its row from its beat-0 cycle to the end of its write window.
  logic [1:0] beat;
  logic buffer_index;
  logic [ROW_W-1:0] rows_q[2*BEATS];

  assign beat = phase_i + 2'd1;
  assign buffer_index = (beat == '0) ? slot_parity_i : !slot_parity_i;

  always_ff @(posedge clk_i) begin
    rows_q[{buffer_index, beat}] <= {ROW_CHECK_W'(0), link_i.side, link_i.data};
  end

  assign rows_o = rows_q;

  // ---------------------------------------------------------------- VERDICTS
  // The verdict is drawn in the beat-0 cycle together with the tag, so the harness's tag rule for
  // a good cell holds for the tag it is written with. It waits one slot, as the real block takes
  // it at the next beat 0, and is then held through the write window.
  logic present_q;
  logic [2:0] drawn_q;  // good, CRC drop, wrong OM of the cell in assembly
  logic [2:0] verdict_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      present_q <= 1'b0;
      drawn_q   <= '0;
      verdict_q <= '0;
    end else if (beat == '0) begin
      present_q <= link_i.kind[1];
      drawn_q   <= {link_i.kind[0], link_i.data[1:0]};
      verdict_q <= drawn_q;
    end
  end

  assign present_o    = present_q;
  assign good_o       = verdict_q[2];
  assign crc_drop_o   = verdict_q[0];
  assign wrong_om_o   = verdict_q[1];
  assign link_error_o = link_i.data[2];

endmodule
