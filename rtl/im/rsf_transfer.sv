// Transfer stage of an input module: bank rows into link transmit buffers, stamps, sync markers, CRC and links.
module rsf_transfer
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    // Both builds use the same transfer stage.
    // verilator lint_off UNUSEDPARAM
    parameter  bit          PACKET    = 1'b0,
    // verilator lint_on UNUSEDPARAM
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned N         = CFG.ports_per_module,
    localparam int unsigned K         = CFG.modules,
    localparam int unsigned C         = CFG.cms
) (
    input logic clk_i,
    input logic rst_ni,
    input logic keep_rst_ni,
    input logic [MOD_W-1:0] im_index_i,
    input logic [EPOCH_W-1:0] epoch_i,
    input logic [1:0] phase_i,
    input logic [K-1:0] direct_up_i,  // direct link and OM in service
    input logic [C-1:0] cm_up_i,  // CM in service
    // input buffer
    input rsf_read_tag_t [N-1:0][BANKS_PER_GROUP-1:0] return_tag_i,
    input logic [N-1:0][BANKS_PER_GROUP-1:0][ROW_W-1:0] return_row_i,
    input rsf_link_plan_t link_plan_i,
    // links
    output rsf_link_beat_t [K-1:0] direct_o,
    output rsf_link_beat_t [C-1:0] cm_o,
    output rsf_cm_setup_t [C-1:0] cm_setup_o,
    // registers and errors
    input reg_req_t reg_req_i,
    output reg_rsp_t reg_rsp_o,
    output logic ecc_corrected_o,
    output logic ecc_drop_o
);

  localparam int unsigned L = K + C;
  localparam int unsigned SLOTS = 2;
  localparam int unsigned LPORT_BITS = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned TAG_BYTES = $bits(rsf_tag_t) / 8;
  localparam int unsigned CRC_BYTES = TAG_BYTES + BEATS * BEAT_W / 8;
  localparam int unsigned CORRECTED_W = $clog2(N * BANKS_PER_GROUP + 1);
  localparam int unsigned LINKS_W = $clog2(MAX_LINKS + 1);
  localparam int unsigned META_W = $bits(rsf_cell_meta_t) - MAX_PORTS;
  localparam int unsigned FLOW_W = 2 * LPORT_BITS + 1;
  localparam int unsigned FLOWS = 1 << FLOW_W;

  typedef logic [ROW_DATA_W-1:0] row_data_t;
  typedef logic [BEAT_W-1:0] beat_data_t;
  typedef logic [META_W-1:0] meta_bits_t;
  typedef logic [FLOW_W-1:0] flow_t;  // {source local port, destination local port, class}

  // SLOT PARITY
  // slot_q is the parity of the slot on the links, so the cell being assembled for the next
  // slot uses the other buffer.
  logic slot_q;
  logic next_slot;

  assign next_slot = !slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= 1'b0;
    end else if (phase_i == 2'd3) begin
      slot_q <= !slot_q;
    end
  end

  // SECDED
  row_data_t [N-1:0][BANKS_PER_GROUP-1:0] decoded;
  logic [N-1:0][BANKS_PER_GROUP-1:0] single_error;
  logic [N-1:0][BANKS_PER_GROUP-1:0] double_error;

  for (genvar group = 0; group < N; group++) begin : g_group
    for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank
      rsf_secded_dec #(
          .DATA_W(ROW_DATA_W)
      ) u_decoder (
          .data_i  (return_row_i[group][bank][ROW_DATA_W-1:0]),
          .check_i (return_row_i[group][bank][ROW_W-1:ROW_DATA_W]),
          .data_o  (decoded[group][bank]),
          .single_o(single_error[group][bank]),
          .double_o(double_error[group][bank])
      );
    end
  end

  // TRANSMIT BUFFERS
  logic [SLOTS-1:0][L-1:0] bound_q;
  logic [SLOTS-1:0][L-1:0] bad_q;
  logic [SLOTS-1:0][L-1:0] bad_now;  // an uncorrectable row loads in this cycle
  logic [SLOTS-1:0][L-1:0][BEATS-1:0] seen_q;
  logic [SLOTS-1:0][MOD_W-1:0] bulk_om_q;
  logic [L-1:0] double_now;
  logic [N-1:0][BANKS_PER_GROUP-1:0] corrected_q;  // rows read with a single-bit error
  logic [CORRECTED_W-1:0] corrected_now;

  // The corrected flags are registered before they are counted and reported, because the
  // decode and the sum do not fit in one cycle behind the bank read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q <= '0;
    end else begin
      for (int unsigned group = 0; group < N; group++) begin
        for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
          corrected_q[group][bank] <= return_tag_i[group][bank].valid && single_error[group][bank];
        end
      end
    end
  end

  always_comb begin
    corrected_now = '0;
    for (int unsigned group = 0; group < N; group++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        corrected_now = corrected_now + CORRECTED_W'(corrected_q[group][bank]);
      end
    end
  end

  always_comb begin
    double_now = '0;
    for (int unsigned group = 0; group < N; group++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        if (return_tag_i[group][bank].valid) begin
          if (return_tag_i[group][bank].slot == next_slot && double_error[group][bank]
              && 32'(return_tag_i[group][bank].link) < L) begin
            double_now[32'(return_tag_i[group][bank].link)%L] = 1'b1;
          end
          if (return_tag_i[group][bank].slot == next_slot && double_error[group][bank]) begin
            double_now[K-1:0] = double_now[K-1:0] | return_tag_i[group][bank].copies[K-1:0];
          end
        end
      end
    end
  end

  // A multicast row goes into the buffer of every direct link it has a copy for.
  logic [N-1:0][BANKS_PER_GROUP-1:0][L-1:0] row_links;

  always_comb begin
    for (int unsigned group = 0; group < N; group++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        row_links[group][bank] = '0;
        if (return_tag_i[group][bank].valid) begin
          if (return_tag_i[group][bank].copies != '0) begin
            row_links[group][bank][K-1:0] = return_tag_i[group][bank].copies[K-1:0];
          end else if (32'(return_tag_i[group][bank].link) < L) begin
            row_links[group][bank][32'(return_tag_i[group][bank].link)%L] = 1'b1;
          end
        end
      end
    end
  end

  // Every access of a bank in a cycle was started in the same window cycle, so all rows that
  // return together belong to one slot. Each link merges the rows once per beat, and the slot
  // only selects which of its buffers loads.
  logic [SLOTS-1:0][L-1:0][BEATS-1:0] beat_load;
  logic [N-1:0][BANKS_PER_GROUP-1:0][SLOTS-1:0][L-1:0] beat_pick;
  logic [N-1:0][BANKS_PER_GROUP-1:0][BEAT_W-1:0] row_data;
  logic [N-1:0][META_W-1:0] row_head;

  always_comb begin
    for (int unsigned group = 0; group < N; group++) begin
      for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
        row_data[group][bank] = decoded[group][bank][BEAT_W-1:0];
        for (int unsigned slot = 0; slot < SLOTS; slot++) begin
          beat_pick[group][bank][slot] = (return_tag_i[group][bank].slot == 1'(slot)) ?
              row_links[group][bank] : '0;
        end
      end
      row_head[group] = decoded[group][0][BEAT_W+:META_W];
    end
    for (int unsigned slot = 0; slot < SLOTS; slot++) begin
      for (int unsigned link = 0; link < L; link++) begin
        bad_now[slot][link] = 1'b0;
        for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
          beat_load[slot][link][bank] = 1'b0;
          for (int unsigned group = 0; group < N; group++) begin
            beat_load[slot][link][bank] |= beat_pick[group][bank][slot][link];
            bad_now[slot][link] |= beat_pick[group][bank][slot][link] && double_error[group][bank];
          end
        end
      end
    end
  end

  // Only the fields that leave the stage are kept: the data of every beat, the meta in beat 0
  // side, and for a direct link the ports of its own OM out of the port map in beat 1 side.
  beat_data_t [L-1:0][BEATS-1:1] current_data;
  beat_data_t [L-1:0] next_first;
  meta_bits_t [L-1:0] next_head;
  logic [K-1:0][N-1:0] next_ports;

  for (genvar link = 0; link < L; link++) begin : g_buffer
    logic [N-1:0][BANKS_PER_GROUP-1:0] pick;
    logic [SLOTS-1:0][BANKS_PER_GROUP-1:0] load;
    logic [N-1:0][N-1:0] ports;
    logic [N-1:0] link_ports;

    for (genvar group = 0; group < N; group++) begin : g_group
      for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank
        assign pick[group][bank] = row_links[group][bank][link];
      end
      if (link < K) begin : g_direct
        assign ports[group] = decoded[group][1][BEAT_W+link*N+:N];
      end else begin : g_cm
        assign ports[group] = '0;
      end
    end

    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      assign load[slot] = beat_load[slot][link];
    end

    rsf_transfer_buffer #(
        .GROUPS(N),
        .HEAD_W(META_W),
        .PORTS (N),
        .DIRECT(link < K)
    ) u_buffer (
        .clk_i       (clk_i),
        .slot_i      (slot_q),
        .pick_i      (pick),
        .load_i      (load),
        .data_i      (row_data),
        .head_i      (row_head),
        .ports_i     (ports),
        .current_o   (current_data[link]),
        .next_first_o(next_first[link]),
        .next_head_o (next_head[link]),
        .next_ports_o(link_ports)
    );

    if (link < K) begin : g_direct_ports
      assign next_ports[link] = link_ports;
    end else begin : g_cm_ports
      logic unused_ports;

      assign unused_ports = ^link_ports;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bound_q   <= '0;
      bad_q     <= '0;
      seen_q    <= '0;
      bulk_om_q <= '0;
    end else begin
      if (link_plan_i.valid) begin
        bound_q[link_plan_i.slot]   <= link_plan_i.bound[L-1:0];
        bad_q[link_plan_i.slot]     <= '0;
        seen_q[link_plan_i.slot]    <= '0;
        bulk_om_q[link_plan_i.slot] <= link_plan_i.bulk_om;
      end
      for (int unsigned slot = 0; slot < SLOTS; slot++) begin
        for (int unsigned link = 0; link < L; link++) begin
          for (int unsigned bank = 0; bank < BANKS_PER_GROUP; bank++) begin
            if (beat_load[slot][link][bank]) begin
              seen_q[slot][link][bank] <= 1'b1;
            end
          end
          if (bad_now[slot][link]) begin
            bad_q[slot][link] <= 1'b1;
          end
        end
      end
    end
  end

  // CM SETUP
  // The last beat of the next slot is decoded in phase 2, so its verdict enters the setup
  // directly rather than through bad_q.
  rsf_cm_setup_t [C-1:0] setup_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else begin
      for (int unsigned cm = 0; cm < C; cm++) begin
        setup_q[cm] <= '0;
        if (phase_i == 2'd2 && bound_q[next_slot][K+cm] && !bad_q[next_slot][K+cm]
            && !double_now[K+cm]) begin
          setup_q[cm].valid   <= 1'b1;
          setup_q[cm].dest_om <= bulk_om_q[next_slot];
          setup_q[cm].parity  <= ^{1'b1, bulk_om_q[next_slot]};
        end
      end
    end
  end

  assign cm_setup_o = setup_q;

  // STAMPS
  logic [L-1:0] send;
  logic [K-1:0] sync_send;
  rsf_tag_t [L-1:0] tag;
  logic [K-1:0][FLOWS-1:0] direct_clear;
  logic [FLOWS-1:0] cm_write;
  logic [K-1:0] bulk_bank;
  flow_t [K-1:0] sync_flow;
  logic [K-1:0] sync_valid;

  rsf_transfer_stamps #(
      .CFG(CFG)
  ) u_stamps (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .keep_rst_ni   (keep_rst_ni),
      .im_index_i    (im_index_i),
      .epoch_i       (epoch_i),
      .phase_i       (phase_i),
      .direct_up_i   (direct_up_i),
      .bound_i       (bound_q[next_slot]),
      .bad_i         (bad_q[next_slot]),
      .next_head_i   (next_head),
      .next_ports_i  (next_ports),
      .bulk_om_i     (bulk_om_q[next_slot]),
      .sync_flow_i   (sync_flow),
      .sync_valid_i  (sync_valid),
      .send_o        (send),
      .sync_send_o   (sync_send),
      .tag_o         (tag),
      .direct_clear_o(direct_clear),
      .cm_write_o    (cm_write),
      .bulk_bank_o   (bulk_bank)
  );

  // SYNC MARKERS
  rsf_transfer_sync #(
      .CFG(CFG)
  ) u_sync (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .cm_up_i       (cm_up_i),
      .direct_clear_i(direct_clear),
      .cm_write_i    (cm_write),
      .bulk_bank_i   (bulk_bank),
      .sync_send_i   (sync_send),
      .sync_flow_o   (sync_flow),
      .sync_valid_o  (sync_valid)
  );

  // CRC
  // The CRC runs over the data beats as they are loaded into the link register, from phase 3
  // on, starting at the state that eight zero bytes leave. The tag's share is a fixed linear
  // map of the registered tag and is added with beat 3, which keeps the stamps off the CRC path.
  localparam logic [31:0] CRC_POLYNOMIAL = 32'hEDB88320;

  function automatic logic [31:0] crc_after_zeros(logic [31:0] start, int unsigned bits);
    logic [31:0] state = start;
    for (int unsigned bit_index = 0; bit_index < bits; bit_index++) begin
      state = (state >> 1) ^ (state[0] ? CRC_POLYNOMIAL : '0);
    end
    return state;
  endfunction

  // Row i holds the tag bits that state bit i depends on, after the tag and the four beats.
  function automatic logic [31:0][SIDE_W-1:0] crc_tag_taps();
    logic [31:0][SIDE_W-1:0] state = '0;
    logic [SIDE_W-1:0] feedback;
    for (int unsigned data_index = 0; data_index < 8 * CRC_BYTES; data_index++) begin
      feedback = state[0];
      if (data_index < SIDE_W) begin
        feedback[data_index] ^= 1'b1;
      end
      for (int unsigned bit_index = 0; bit_index < 31; bit_index++) begin
        state[bit_index] = state[bit_index+1] ^ (CRC_POLYNOMIAL[bit_index] ? feedback : '0);
      end
      state[31] = CRC_POLYNOMIAL[31] ? feedback : '0;
    end
    return state;
  endfunction

  localparam logic [31:0] CRC_DATA_START = crc_after_zeros(32'hffff_ffff, 8 * TAG_BYTES);
  localparam logic [31:0][SIDE_W-1:0] CRC_TAG_TAPS = crc_tag_taps();

  logic [L-1:0] tx_send_q;
  logic [K-1:0] tx_sync_q;
  rsf_tag_t [L-1:0] tx_tag_q;
  logic [L-1:0][31:0] crc_q;
  logic [L-1:0][31:0] crc_step;
  logic [L-1:0][31:0] crc_tag;
  logic [L-1:0][31:0] crc_final;
  beat_data_t [L-1:0] out_data;

  // Markers and idle links both carry idle data.
  always_comb begin
    for (int unsigned link = 0; link < L; link++) begin
      unique case (phase_i)
        2'd3:    out_data[link] = send[link] ? next_first[link] : IDLE_DATA;
        2'd0:    out_data[link] = tx_send_q[link] ? current_data[link][1] : IDLE_DATA;
        2'd1:    out_data[link] = tx_send_q[link] ? current_data[link][2] : IDLE_DATA;
        default: out_data[link] = tx_send_q[link] ? current_data[link][3] : IDLE_DATA;
      endcase
      for (int unsigned bit_index = 0; bit_index < 32; bit_index++) begin
        crc_tag[link][bit_index] = ^(tx_tag_q[link] & CRC_TAG_TAPS[bit_index]);
      end
    end
  end

  for (genvar link = 0; link < L; link++) begin : g_crc
    rsf_crc32 #(
        .BYTES(BEAT_W / 8)
    ) u_crc (
        .crc_i (phase_i == 2'd3 ? CRC_DATA_START : crc_q[link]),
        .data_i(out_data[link]),
        .crc_o (crc_step[link])
    );
  end

  assign crc_final = ~(crc_step ^ crc_tag);

  // LINK OUTPUTS
  localparam rsf_link_beat_t IDLE_BEAT = '{kind: LINK_IDLE, data: IDLE_DATA, side: IDLE_SIDE};

  rsf_link_beat_t [L-1:0] out_q;
  logic [L-1:0] marker_now;
  logic [L-1:0] marker_out;

  always_comb begin
    for (int unsigned link = 0; link < L; link++) begin
      marker_now[link] = link < K && sync_send[link%K];
      marker_out[link] = link < K && tx_sync_q[link%K];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q     <= {L{IDLE_BEAT}};
      tx_send_q <= '0;
      tx_sync_q <= '0;
      tx_tag_q  <= '0;
      crc_q     <= '0;
    end else begin
      if (phase_i == 2'd3) begin
        tx_sync_q <= sync_send;
      end
      for (int unsigned link = 0; link < L; link++) begin
        crc_q[link] <= crc_step[link];
        out_q[link].data <= out_data[link];
        unique case (phase_i)
          2'd3: begin
            tx_send_q[link]  <= send[link];
            tx_tag_q[link]   <= tag[link];
            out_q[link].kind <= send[link] ? LINK_CELL : marker_now[link] ? LINK_SYNC : LINK_IDLE;
            out_q[link].side <= (send[link] || marker_now[link]) ? SIDE_W'(tag[link]) : IDLE_SIDE;
          end
          2'd0, 2'd1: begin
            out_q[link].kind <= tx_send_q[link] ? LINK_CELL : marker_out[link] ? LINK_SYNC : LINK_IDLE;
            out_q[link].side <= (tx_send_q[link] || marker_out[link]) ? '0 : IDLE_SIDE;
          end
          default: begin
            out_q[link].kind <= tx_send_q[link] ? LINK_CELL : marker_out[link] ? LINK_SYNC : LINK_IDLE;
            out_q[link].side <= (tx_send_q[link] || marker_out[link]) ?
                SIDE_W'(crc_final[link]) : IDLE_SIDE;
          end
        endcase
      end
    end
  end

  for (genvar om = 0; om < K; om++) begin : g_direct
    assign direct_o[om] = out_q[om];
  end

  for (genvar cm = 0; cm < C; cm++) begin : g_cm
    assign cm_o[cm] = out_q[K+cm];
  end

  // REGISTERS
  localparam logic [11:0] REG_DIRECT = 12'h000;
  localparam logic [11:0] REG_CM = 12'h004;
  localparam logic [11:0] REG_CORRECTED = 12'h008;
  localparam logic [11:0] REG_ECC_DROPS = 12'h00c;
  localparam logic [11:0] REG_SYNC = 12'h010;

  logic [LINKS_W-1:0] direct_sent;
  logic [LINKS_W-1:0] cm_sent;
  logic [LINKS_W-1:0] ecc_drops;
  logic [LINKS_W-1:0] markers_sent;
  logic [31:0] direct_count;
  logic [31:0] cm_count;
  logic [31:0] corrected_count;
  logic [31:0] drop_count;
  logic [31:0] sync_count;
  logic reg_write;
  reg_rsp_t reg_rsp_q;
  logic unused_reg_bits;

  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign unused_reg_bits = ^{reg_req_i.addr[15:12], reg_req_i.wdata};

  always_comb begin
    direct_sent = '0;
    cm_sent = '0;
    ecc_drops = '0;
    markers_sent = '0;
    if (phase_i == 2'd3) begin
      for (int unsigned link = 0; link < L; link++) begin
        if (link < K) begin
          direct_sent = direct_sent + LINKS_W'(send[link]);
        end else begin
          cm_sent = cm_sent + LINKS_W'(send[link]);
        end
        ecc_drops = ecc_drops + LINKS_W'(bound_q[next_slot][link] && bad_q[next_slot][link]);
      end
      for (int unsigned om = 0; om < K; om++) begin
        markers_sent = markers_sent + LINKS_W'(sync_send[om]);
      end
    end
  end

  rsf_counter #(
      .STEP_W(LINKS_W)
  ) u_direct_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_DIRECT),
      .step_i (direct_sent),
      .value_o(direct_count)
  );

  rsf_counter #(
      .STEP_W(LINKS_W)
  ) u_cm_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_CM),
      .step_i (cm_sent),
      .value_o(cm_count)
  );

  rsf_counter #(
      .STEP_W(CORRECTED_W)
  ) u_corrected_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_CORRECTED),
      .step_i (corrected_now),
      .value_o(corrected_count)
  );

  rsf_counter #(
      .STEP_W(LINKS_W)
  ) u_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_ECC_DROPS),
      .step_i (ecc_drops),
      .value_o(drop_count)
  );

  rsf_counter #(
      .STEP_W(LINKS_W)
  ) u_sync_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_SYNC),
      .step_i (markers_sent),
      .value_o(sync_count)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_q <= '0;
    end else begin
      reg_rsp_q.ready <= reg_req_i.valid;
      reg_rsp_q.error <= 1'b0;
      reg_rsp_q.rdata <= '0;
      if (reg_req_i.valid) begin
        unique case (reg_req_i.addr[11:0])
          REG_DIRECT:    reg_rsp_q.rdata <= direct_count;
          REG_CM:        reg_rsp_q.rdata <= cm_count;
          REG_CORRECTED: reg_rsp_q.rdata <= corrected_count;
          REG_ECC_DROPS: reg_rsp_q.rdata <= drop_count;
          REG_SYNC:      reg_rsp_q.rdata <= sync_count;
          default:       reg_rsp_q.error <= 1'b1;
        endcase
      end
    end
  end

  assign reg_rsp_o = reg_rsp_q;
  assign ecc_corrected_o = corrected_q != '0;

  // DROP EVENT
  // The drop flag is registered in phase 2 from the verdicts that bad_q will hold in phase 3,
  // so it leaves a flop in the same cycle as the count. No plan loads in phase 2.
  logic drop_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_q <= 1'b0;
    end else begin
      drop_q <= phase_i == 2'd2
          && (bound_q[next_slot] & (bad_q[next_slot] | bad_now[next_slot])) != '0;
    end
  end

  assign ecc_drop_o = drop_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar link = 0; link < L; link++) begin : g_checks
    a_cell_complete :
    assert property (phase_i == 2'd3 && bound_q[next_slot][link] |-> seen_q[next_slot][link] == '1);
    for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank
      logic [N-1:0] picks;
      for (genvar group = 0; group < N; group++) begin : g_group
        assign picks[group] = row_links[group][bank][link];
      end
      a_one_row :
      assert property ($onehot0(picks));
    end
  end

  for (genvar bank = 0; bank < BANKS_PER_GROUP; bank++) begin : g_bank_slot
    logic [N-1:0] valid_rows;
    logic [N-1:0] odd_rows;
    for (genvar group = 0; group < N; group++) begin : g_group
      assign valid_rows[group] = return_tag_i[group][bank].valid;
      assign odd_rows[group]   = return_tag_i[group][bank].valid && return_tag_i[group][bank].slot;
    end
    a_bank_one_slot :
    assert property (odd_rows == '0 || odd_rows == valid_rows);
  end

  a_plan_phase :
  assert property (link_plan_i.valid |-> phase_i == 2'd3 && link_plan_i.slot == next_slot);
  a_drop_event :
  assert property (ecc_drop_o == (ecc_drops != '0));
  a_register_answer :
  assert property (reg_req_i.valid |=> reg_rsp_o.ready);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
