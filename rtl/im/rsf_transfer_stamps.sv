// Stamps of the transfer stage: link keys, stamp counters, tags and the flow events of the markers.
module rsf_transfer_stamps
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG        = RSF_CFG_FULL,
    localparam int unsigned N          = CFG.ports_per_module,
    localparam int unsigned K          = CFG.modules,
    localparam int unsigned L          = K + CFG.cms,
    localparam int unsigned LPORT_BITS = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned FLOW_W     = 2 * LPORT_BITS + 1,
    localparam int unsigned FLOWS      = 1 << FLOW_W,
    localparam int unsigned META_W     = $bits(rsf_cell_meta_t) - MAX_PORTS
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  logic                               keep_rst_ni,
    input  logic     [  MOD_W-1:0]             im_index_i,
    input  logic     [EPOCH_W-1:0]             epoch_i,
    input  logic     [        1:0]             phase_i,
    input  logic     [      K-1:0]             direct_up_i,
    // cells of the next slot
    input  logic     [      L-1:0]             bound_i,
    input  logic     [      L-1:0]             bad_i,
    input  logic     [      L-1:0][META_W-1:0] next_head_i,
    input  logic     [      K-1:0][     N-1:0] next_ports_i,
    input  logic     [  MOD_W-1:0]             bulk_om_i,
    // picked markers
    input  logic     [      K-1:0][FLOW_W-1:0] sync_flow_i,
    input  logic     [      K-1:0]             sync_valid_i,
    // links of the next slot
    output logic     [      L-1:0]             send_o,
    output logic     [      K-1:0]             sync_send_o,
    output rsf_tag_t [      L-1:0]             tag_o,
    // flow events
    output logic     [      K-1:0][ FLOWS-1:0] direct_clear_o,
    output logic     [  FLOWS-1:0]             cm_write_o,
    output logic     [      K-1:0]             bulk_bank_o
);

  localparam int unsigned OM_BITS = (K > 1) ? $clog2(K) : 1;
  localparam int unsigned LINKS_W = $clog2(MAX_LINKS + 1);

  typedef logic [FLOW_W-1:0] flow_t;  // {source local port, destination local port, class}

  // STAMPS
  // Up to eight cells on one OM bank take stamps in one cycle. Each takes the counter plus
  // the number of earlier links in this slot with the same key, and the counter moves on by
  // the total. A multicast copy goes only on the direct link of its OM, so its own counter
  // (per source port, OM and class) takes at most one stamp a slot.
  logic [SEQ_W-1:0] stamp_q[K][FLOWS];
  logic [SEQ_W-1:0] mc_stamp_q[K][N][NUM_CLASSES];
  logic [L-1:0] copy_link;
  logic [L-1:0] send;
  logic [K-1:0] sync_send;
  rsf_cell_meta_t [L-1:0] meta;
  logic [L-1:0][LPORT_BITS-1:0] key_source;
  logic [L-1:0][LPORT_BITS-1:0] key_dest;
  logic [L-1:0] key_class;
  flow_t [L-1:0] key_flow;
  logic [L-1:0][MOD_W-1:0] key_om;
  logic [L-1:0][SEQ_W-1:0] seq;
  rsf_tag_t [L-1:0] tag;

  // Link keys
  // A direct link with no cell to send carries the picked marker, whose key takes the place
  // of the cell's key in the stamp read.
  always_comb begin
    sync_send = '0;
    for (int unsigned link = 0; link < L; link++) begin
      send[link] = bound_i[link] && !bad_i[link];
      meta[link] = rsf_cell_meta_t'({next_head_i[link], MAX_PORTS'(0)});
      copy_link[link] = link < K && meta[link].mcast;
      key_source[link] = LPORT_BITS'(meta[link].src_port);
      key_dest[link] = LPORT_BITS'(meta[link].dest_lport);
      key_class[link] = meta[link].cls;
      key_om[link] = copy_link[link] ? MOD_W'(link) : meta[link].dest_om;
      if (link < K) begin
        sync_send[link%K] = !send[link] && sync_valid_i[link%K] && direct_up_i[link%K];
        if (sync_send[link%K]) begin
          {key_source[link], key_dest[link], key_class[link]} = sync_flow_i[link%K];
          copy_link[link] = 1'b0;
          key_om[link] = MOD_W'(link);
        end
      end
      key_flow[link] = {key_source[link], key_dest[link], key_class[link]};
    end
  end

  // Counter reads
  // A direct link reads the bank of its own OM and every CM link reads the bank of the bulk
  // OM, which is selected once. This keeps each read to one bank instead of all K of them,
  // and the checks below hold every key to that bank.
  logic [SEQ_W-1:0] bulk_stamps[FLOWS];
  logic [L-1:0][SEQ_W-1:0] stamp_base;
  logic [L-1:0][LINKS_W-1:0] earlier_count;

  always_comb begin
    bulk_stamps = stamp_q[OM_BITS'(bulk_om_i)];
    for (int unsigned link = 0; link < L; link++) begin
      if (link < K) begin
        stamp_base[link] = copy_link[link] ?
            mc_stamp_q[link%K][key_source[link]][key_class[link]] :
            stamp_q[link%K][key_flow[link]];
      end else begin
        stamp_base[link] = bulk_stamps[key_flow[link]];
      end
      earlier_count[link] = '0;
      for (int unsigned earlier = 0; earlier < link; earlier++) begin
        if (send[earlier] && !copy_link[earlier] && !copy_link[link]
            && key_om[earlier] == key_om[link] && key_flow[earlier] == key_flow[link]) begin
          earlier_count[link] = earlier_count[link] + 1'b1;
        end
      end
      seq[link] = stamp_base[link] + SEQ_W'(earlier_count[link]);
    end
  end

  // Tags
  always_comb begin
    for (int unsigned link = 0; link < L; link++) begin
      tag[link] = '0;
      tag[link].src_port = meta[link].src_port;
      tag[link].dest_om = key_om[link];
      tag[link].dest_ports = MAX_PORTS_PER_MODULE'(1) << key_dest[link];
      if (link < K && copy_link[link]) begin
        tag[link].dest_ports = MAX_PORTS_PER_MODULE'(next_ports_i[link%K]);
      end
      tag[link].cls   = key_class[link];
      tag[link].mcast = copy_link[link];
      tag[link].group = meta[link].group;
      if (link < K && sync_send[link%K]) begin
        tag[link].src_port = PORT_W'(32'(im_index_i) * N + 32'(key_source[link]));
        tag[link].group = '0;
      end
      tag[link].seq   = seq[link];
      tag[link].epoch = epoch_i;
    end
  end

  // Counter updates
  // Only the direct link of an OM and the CM links can reach its bank, and the CM links reach
  // only the bank of the bulk OM. The bulk bank's new values are worked out once, and every
  // other bank takes at most the one write of its direct link.
  logic [L-1:0] stamp_take;
  logic [LINKS_W-1:0] bulk_hits[FLOWS];
  logic [FLOWS-1:0] bulk_write;
  logic [FLOWS-1:0] cm_write;
  logic [SEQ_W-1:0] bulk_next[FLOWS];
  logic [K-1:0][FLOWS-1:0] direct_write;
  logic [K-1:0][FLOWS-1:0] direct_clear;
  logic [K-1:0] bulk_bank;

  assign stamp_take = send & ~copy_link;

  always_comb begin
    for (int unsigned om = 0; om < K; om++) begin
      bulk_bank[om] = bulk_om_i == MOD_W'(om);
      direct_write[om] = '0;
      direct_clear[om] = '0;
      direct_write[om][key_flow[om]] = stamp_take[om];
      direct_clear[om][key_flow[om]] = stamp_take[om] || sync_send[om];
    end
    for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
      bulk_hits[flow] = '0;
      for (int unsigned link = K; link < L; link++) begin
        bulk_hits[flow] = bulk_hits[flow]
            + LINKS_W'(stamp_take[link] && key_flow[link] == flow_t'(flow));
      end
      cm_write[flow] = bulk_hits[flow] != '0;
      for (int unsigned om = 0; om < K; om++) begin
        if (bulk_bank[om] && direct_write[om][flow]) begin
          bulk_hits[flow] = bulk_hits[flow] + 1'b1;
        end
      end
      bulk_write[flow] = bulk_hits[flow] != '0;
      bulk_next[flow]  = bulk_stamps[flow] + SEQ_W'(bulk_hits[flow]);
    end
  end

  // The stamps are kept through a reset of the IM alone, so its flows go on without a gap.
  always_ff @(posedge clk_i or negedge keep_rst_ni) begin
    if (!keep_rst_ni) begin
      for (int unsigned om = 0; om < K; om++) begin
        for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
          stamp_q[om][flow] <= '0;
        end
        for (int unsigned source = 0; source < N; source++) begin
          for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
            mc_stamp_q[om][source][cls] <= '0;
          end
        end
      end
    end else if (phase_i == 2'd3) begin
      for (int unsigned om = 0; om < K; om++) begin
        for (int unsigned flow = 0; flow < FLOWS; flow ++) begin
          if (bulk_bank[om] && bulk_write[flow]) begin
            stamp_q[om][flow] <= bulk_next[flow];
          end else if (direct_write[om][flow]) begin
            stamp_q[om][flow] <= seq[om] + 1'b1;
          end
        end
        if (send[om] && copy_link[om]) begin
          mc_stamp_q[om][key_source[om]][key_class[om]] <= seq[om] + 1'b1;
        end
      end
    end
  end

  assign send_o = send;
  assign sync_send_o = sync_send;
  assign tag_o = tag;
  assign direct_clear_o = direct_clear;
  assign cm_write_o = cm_write;
  assign bulk_bank_o = bulk_bank;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar link = 0; link < L; link++) begin : g_checks
    a_copy_has_ports :
    assert property (phase_i == 2'd3 && send[link] && copy_link[link] |-> tag[link].dest_ports != '0);
    if (link < K) begin : g_direct_bank
      a_direct_bank :
      assert property (phase_i == 2'd3 && stamp_take[link] |-> key_om[link] == MOD_W'(link));
      a_marker_idle_link :
      assert property (phase_i == 2'd3 && sync_send[link%K] |-> !send[link]);
    end else begin : g_bulk_bank
      a_bulk_bank :
      assert property (phase_i == 2'd3 && stamp_take[link] |-> key_om[link] == bulk_om_i);
      a_copies_direct_only :
      assert property (phase_i == 2'd3 && send[link] |-> !meta[link].mcast);
    end
  end
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
