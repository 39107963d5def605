// Output-buffer input link: beat capture, SECDED encode, CRC and link checks.
module rsf_output_buffer_link
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [MOD_W-1:0] om_index_i,
    input logic [LINK_W-1:0] link_index_i,
    input logic [1:0] phase_i,
    input logic slot_parity_i,  // parity of the current slot
    input rsf_link_beat_t link_i,
    output logic [ROW_W-1:0] rows_o[2*BEATS],  // [buffer*BEATS + beat]
    output logic present_o,  // beat 0 of the latest slot was a cell or a sync marker
    output logic good_o,  // verdicts, held for the write window
    output logic crc_drop_o,
    output logic wrong_om_o,
    output logic link_error_o
);

  // Kept as its own model class so the simulator builds it once for all instances.
  /* verilator no_inline_module */

  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned LPORT_IW = $clog2(N);
  localparam int unsigned TAG_BYTES = SIDE_W / 8;
  localparam int unsigned BEAT_BYTES = BEAT_W / 8;
  localparam logic [31:0] CRC_START = 32'hFFFFFFFF;
  localparam logic [31:0] CRC_INVERT = 32'hFFFFFFFF;
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  // ---------------------------------------------------------------- CAPTURE
  // link_q holds beat b of a slot in phase (b + 3) mod 4. Beat 0 lands in the buffer of the slot
  // it arrived in and beats 1 to 3 in the same buffer one slot later.
  rsf_link_beat_t link_q;
  logic [1:0] beat;
  logic buffer_index;
  logic [ROW_CHECK_W-1:0] check;
  logic [ROW_W-1:0] rows_q[2*BEATS];
  logic [SIDE_W-1:0] stored_side;
  logic sync_q;  // the item in assembly is a sync marker
  logic middle_beat;  // beat 1 or 2 in link_q

  assign beat = phase_i + 2'd1;
  assign middle_beat = beat == 2'd1 || beat == 2'd2;
  assign buffer_index = (beat == '0) ? slot_parity_i : !slot_parity_i;

  // Beats 1 and 2 must arrive with zero side, which the link monitor checks. They are stored with
  // zero side whatever came, apart from the beat 1 bit that marks a sync marker for the egress port.
  always_comb begin
    stored_side = link_q.side;
    if (middle_beat) begin
      stored_side = '0;
      stored_side[SIDE_SYNC_BIT] = beat == 2'd1 && sync_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_q <= IDLE_BEAT;
    end else begin
      link_q <= link_i;
    end
  end

  rsf_secded_enc #(
      .DATA_W(ROW_DATA_W)
  ) u_encode (
      .data_i ({stored_side, link_q.data}),
      .check_o(check)
  );

  // Row storage only, read under the write schedule.
  always_ff @(posedge clk_i) begin
    rows_q[{buffer_index, beat}] <= {check, stored_side, link_q.data};
  end

  assign rows_o = rows_q;

  // ---------------------------------------------------------------- CRC
  logic [31:0] crc_q;
  logic [31:0] crc_tag;
  logic [31:0] crc_next;

  rsf_crc32 #(
      .BYTES(TAG_BYTES)
  ) u_crc_tag (
      .crc_i (CRC_START),
      .data_i(link_q.side),
      .crc_o (crc_tag)
  );

  rsf_crc32 #(
      .BYTES(BEAT_BYTES)
  ) u_crc_step (
      .crc_i ((beat == '0) ? crc_tag : crc_q),  // tag bytes first, then the data of each beat
      .data_i(link_q.data),
      .crc_o (crc_next)
  );

  // ---------------------------------------------------------------- LINK MONITOR
  logic cell_q;  // the cell in assembly started with a cell beat 0
  logic broken_q;  // a later beat of that item was of another kind
  logic tag_ok_q;
  logic [31:0] crc_sent_q;
  logic link_error;
  logic side_error;
  logic direct;
  logic sync_start;
  rsf_tag_t tag;
  logic unused_tag;

  assign tag = link_q.side;
  assign unused_tag = ^{tag.reserved, tag.group, tag.seq, tag.epoch, tag.cls};

  // ---------------------------------------------------------------- TAG CHECK
  // A unicast tag names one local port. A multicast copy names any local ports, and it can only
  // come on the direct link from the IM of its source port.
  logic ports_local;
  logic ports_one;
  logic source_direct;
  logic tag_ok;

  assign ports_local = tag.dest_ports != '0 && 32'(tag.dest_ports) < (1 << N);
  assign ports_one = (tag.dest_ports & (tag.dest_ports - 1'b1)) == '0;
  assign direct = 32'(link_index_i) < CFG.modules;
  assign source_direct = direct && 32'(tag.src_port >> LPORT_IW) == 32'(link_index_i);
  assign tag_ok = tag.dest_om == om_index_i && ports_local
      && (tag.mcast ? source_direct : ports_one);

  // A sync marker is a unicast tag from the IM of its source port, so it also needs the direct
  // link of that IM. A marker beat 0 with cell data is taken as a damaged cell, not as a marker.
  assign sync_start = link_q.kind == LINK_SYNC && link_q.data == IDLE_DATA && direct;

  assign side_error = middle_beat && (link_q.kind == LINK_CELL || link_q.kind == LINK_SYNC)
      && link_q.side != '0;

  always_comb begin
    unique case (link_q.kind)
      LINK_CELL: link_error = beat != '0 && !cell_q;
      LINK_SYNC: link_error = link_q.data != IDLE_DATA || !direct || (beat != '0 && !sync_q);
      LINK_IDLE: begin
        link_error = link_q.data != IDLE_DATA || link_q.side != IDLE_SIDE
            || (beat != '0 && (cell_q || sync_q));
      end
      default:   link_error = 1'b1;
    endcase
    link_error |= side_error;
  end

  // ---------------------------------------------------------------- VERDICT
  // In the beat-0 cycle crc_q still holds the finished CRC of the previous cell, so the verdict
  // is taken there and held through the next slot, the write window of that cell.
  logic crc_ok;
  logic good_q;
  logic crc_drop_q;
  logic wrong_om_q;
  logic link_error_q;
  logic item_q;
  logic [1:0] item_kind;

  assign item_q = cell_q || sync_q;
  assign item_kind = sync_q ? LINK_SYNC : LINK_CELL;
  assign crc_ok = (crc_q ^ CRC_INVERT) == crc_sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q       <= 1'b0;
      sync_q       <= 1'b0;
      broken_q     <= 1'b0;
      tag_ok_q     <= 1'b0;
      crc_sent_q   <= '0;
      crc_q        <= '0;
      good_q       <= 1'b0;
      crc_drop_q   <= 1'b0;
      wrong_om_q   <= 1'b0;
      link_error_q <= 1'b0;
    end else begin
      link_error_q <= link_error;
      crc_q        <= crc_next;
      if (beat == '0) begin
        good_q <= item_q && !broken_q && crc_ok && tag_ok_q;
        crc_drop_q <= item_q && (broken_q || !crc_ok);
        wrong_om_q <= item_q && !broken_q && crc_ok && !tag_ok_q;
        cell_q <= link_q.kind == LINK_CELL;
        sync_q <= sync_start;
        broken_q <= 1'b0;
        tag_ok_q <= tag_ok && !(sync_start && tag.mcast);
      end else begin
        if (link_q.kind != item_kind || (sync_q && link_q.data != IDLE_DATA)) begin
          broken_q <= 1'b1;
        end
        if (beat == 2'(BEATS - 1)) begin
          crc_sent_q <= link_q.side[31:0];
        end
      end
    end
  end

  assign present_o    = item_q;
  assign good_o       = good_q;
  assign crc_drop_o   = crc_drop_q;
  assign wrong_om_o   = wrong_om_q;
  assign link_error_o = link_error_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  a_one_item_kind :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(cell_q && sync_q));
  a_one_verdict :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {good_q, crc_drop_q, wrong_om_q}
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
