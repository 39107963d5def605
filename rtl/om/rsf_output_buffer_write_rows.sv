// Write rows of the output buffer banks, beat b of the link of each bank's access.
module rsf_output_buffer_write_rows
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    localparam int unsigned L          = CFG.modules + CFG.cms,
    localparam int unsigned BANKS      = CFG.ports_per_module * BANKS_PER_GROUP,
    localparam int unsigned LINK_SLOTS = 2 ** LINK_W
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              slot_parity_i,
    input  logic [ ROW_W-1:0] link_rows_i  [LINK_SLOTS][2*BEATS],  // rows of links past L are zero
    input  logic [LINK_W-1:0] bank_link_i  [     BANKS],           // bank b of group g at g*4 + b
    output logic [ ROW_W-1:0] write_row_o  [     BANKS]
);

  localparam int unsigned LINK_IW = (L > 1) ? $clog2(L) : 1;
  localparam int unsigned LINK_PICKS = 2 ** LINK_IW;

  // ---------------------------------------------------------------- BUFFER PER BEAT
  // Bank b only ever writes beat b, and a write reads the buffer of the slot parity of its start
  // cycle, which is the same in every group. The buffer is picked once per beat and link from a
  // delayed copy of the parity, so each bank only selects the link.
  logic [BANKS_PER_GROUP-1:1] parity_q;
  logic [BANKS_PER_GROUP-1:0] beat_parity;
  logic [ROW_W-1:0] window_rows[BANKS_PER_GROUP][LINK_PICKS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_q <= '0;
    end else begin
      parity_q[1] <= slot_parity_i;
      for (int b = 2; b < BANKS_PER_GROUP; b++) parity_q[b] <= parity_q[b-1];
    end
  end

  assign beat_parity = {parity_q, slot_parity_i};

  // Numbers past L are kept zero here, so the link select folds to L inputs.
  always_comb begin
    for (int b = 0; b < BANKS_PER_GROUP; b++) begin
      for (int l = 0; l < LINK_PICKS; l++) begin
        window_rows[b][l] = '0;
        if (l < L) begin
          window_rows[b][l] = beat_parity[b] ? link_rows_i[l][BEATS+b] : link_rows_i[l][b];
        end
      end
    end
  end

  // ---------------------------------------------------------------- LINK PER BANK
  logic unused_link;

  always_comb begin
    unused_link = 1'b0;
    for (int bank = 0; bank < BANKS; bank++) begin
      write_row_o[bank] = window_rows[bank%BANKS_PER_GROUP][bank_link_i[bank][LINK_IW-1:0]];
      unused_link ^= ^(bank_link_i[bank] >> LINK_IW);
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Up to the select width the row equals the direct pick of buffer and link.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank_checks
    localparam int unsigned BEAT = bank % BANKS_PER_GROUP;

    a_direct_pick :
    assert property (32'(bank_link_i[bank]) < LINK_PICKS |-> write_row_o[bank] ==
        link_rows_i[bank_link_i[bank]][beat_parity[BEAT] ? BEATS + BEAT : BEAT]);
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
