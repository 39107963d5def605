// Reassembly against the packet reference model, behind a stand-in output buffer.
// verilator lint_off BLKSEQ
module reasm_check_bench
  import rsf_pkg::*;
  import rsf_pkt_tb_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter int PORT = 21,
    parameter string BUILD = "full"
);

  localparam int N = CFG.ports_per_module;
  localparam int ROWS = CFG.ob_cells;
  localparam int ADDR_W = $clog2(CFG.ob_cells);
  localparam int MAX_BYTES = pkt_max_bytes(CFG);
  localparam int PACKET_CELLS = pkt_max_cells(CFG);
  localparam int STREAMS = 12;
  localparam int TIMEOUT_RESET = 1024;
  localparam int PARTIAL_MAX_RESET = 2 * CFG.modules * ((MAX_BYTES + 111) / 112);
  localparam int MAX_READS_WAITING = 8;
  localparam int CLASS_MAP = 'haa;

  // ---------------------------------------------------------------- CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic [1:0] phase = '0;
  longint cycle = 0;
  bit active = 1'b0;

  always #1 clk = !clk;

  always_ff @(posedge clk) begin
    phase <= phase + 1'b1;
    cycle <= cycle + 1;
  end

  function automatic longint slot_now();
    return cycle >> 2;
  endfunction

  rsf_ctrl_t ctrl = '0;
  logic desc_valid = 1'b0;
  logic desc_ready;
  rsf_pkt_desc_t desc;
  logic read_valid;
  logic read_ready = 1'b0;
  logic [CELL_ADDR_W-1:0] read_addr;
  logic release_valid;
  logic release_ready = 1'b0;
  logic [CELL_ADDR_W-1:0] release_addr;
  logic beat_valid = 1'b0;
  logic beat_ready;
  logic [BEAT_W-1:0] beat_data;
  logic [SIDE_W-1:0] beat_side;
  logic beat_last;
  logic [PKT_BEAT_W-1:0] tdata;
  logic [PKT_KEEP_W-1:0] tkeep;
  logic tvalid;
  logic tlast;
  logic [PKT_TUSER_OUT_W-1:0] tuser;
  logic tready = 1'b0;
  logic stalled;
  rsf_reg_req_t reg_req = '0;
  rsf_reg_rsp_t reg_rsp;

  rsf_pkt_reassembly #(
      .CFG(CFG)
  ) u_reassembly (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_index_i   (PORT_W'(PORT)),
      .phase_i        (phase),
      .ctrl_i         (ctrl),
      .desc_valid_i   (desc_valid),
      .desc_ready_o   (desc_ready),
      .desc_i         (desc),
      .read_valid_o   (read_valid),
      .read_ready_i   (read_ready),
      .read_addr_o    (read_addr),
      .release_valid_o(release_valid),
      .release_ready_i(release_ready),
      .release_addr_o (release_addr),
      .beat_valid_i   (beat_valid),
      .beat_ready_o   (beat_ready),
      .beat_data_i    (beat_data),
      .beat_side_i    (beat_side),
      .beat_last_i    (beat_last),
      .m_axis_tdata_o (tdata),
      .m_axis_tkeep_o (tkeep),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tlast_o (tlast),
      .m_axis_tuser_o (tuser),
      .m_axis_tready_i(tready),
      .stalled_o      (stalled),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp)
  );

`include "pkt_check_common.svh"

  // ---------------------------------------------------------------- ROW STORE
  logic [1023:0] row_cell[ROWS];
  logic [SIDE_W-1:0] row_tag[ROWS];
  int row_bad[ROWS];  // 0 good, 1 CRC fails at the read, 2 or 3 the tag at the read misses this port
  int free_rows[$];

  // Unicast stamps run per source and class; a skipped cell still used its stamp. An IM
  // restart would change the epoch and start the stamps anywhere.
  int stamp_next[64][2];
  int epoch_of[64];

  function automatic logic [SIDE_W-1:0] make_tag(int src, int cls, bit mcast, int seq);
    rsf_tag_t tag = '0;
    tag.src_port = PORT_W'(src);
    tag.dest_om = MOD_W'(PORT / N);
    tag.dest_ports = MAX_PORTS_PER_MODULE'(1 << (PORT % N));
    if (mcast) tag.dest_ports |= MAX_PORTS_PER_MODULE'(pkt_random(256)) & ((1 << N) - 1);
    tag.cls = cls[0];
    tag.mcast = mcast;
    tag.seq = SEQ_W'(seq);
    tag.epoch = EPOCH_W'(epoch_of[src]);
    tag.group = GROUP_W'(pkt_random(MCAST_GROUPS));
    return SIDE_W'(tag);
  endfunction

  function automatic logic [31:0] cell_crc(logic [SIDE_W-1:0] tag, logic [1023:0] cell_bits);
    return 32'(pkt_crc32({cell_bits, tag}, 136));
  endfunction

  // ---------------------------------------------------------------- STREAMS
  typedef enum int {
    CUT_NONE,
    CUT_SKIP,
    CUT_TWICE,
    CUT_INDEX,
    CUT_ERROR,
    CUT_ABORTED,
    CUT_BAD_READ,
    CUT_STOP,
    CUTS
  } cut_e;

  typedef struct {
    bit   busy;
    int   id;
    int   src;
    int   cls;
    bit   mcast;
    int   cells;
    int   next;
    bit   repeat_pending;
    cut_e cut;
    int   cut_cell;
    longint resume_slot;  // a stopped context gets no cell before this slot
  } stream_t;

  stream_t streams[STREAMS];
  int size_min = 64;
  int size_max = MAX_BYTES;
  int cut_percent = 0;
  bit stop_cuts = 1'b0;  // the timeout run also stops packets halfway
  bit generating = 1'b0;
  int packets_left = 0;
  int turn = 0;
  longint cut_count[CUTS];

  // A context is a source port and class. Stream s owns sources 4s to 4s + 3, so no two
  // streams share a context.
  task automatic start_packet(int s);
    int tc = pkt_random(8);
    int src = 4 * s + pkt_random(4);
    int length = size_min + pkt_random(size_max - size_min + 1);
    int id;
    bit mcast = pkt_random(100) < 15;
    if (pkt_random(100) < 2) begin
      epoch_of[src] = (epoch_of[src] + 1) % 16;
      stamp_next[src] = '{pkt_random(65536), pkt_random(65536)};
    end
    id = pkt_send(src, 0, tc, length, FAULT_NONE);
    void'(pkt_ingest(src));
    streams[s].busy = 1'b1;
    streams[s].id = id;
    streams[s].src = src;
    streams[s].cls = pkt_packet_class(id);
    streams[s].mcast = mcast;
    streams[s].cells = pkt_seg_cells(id);
    streams[s].next = 0;
    streams[s].repeat_pending = 1'b0;
    streams[s].cut = CUT_NONE;
    streams[s].cut_cell = pkt_random(streams[s].cells);
    if (pkt_random(100) < cut_percent) begin
      streams[s].cut = stop_cuts ? CUT_STOP : cut_e'(1 + pkt_random(CUT_STOP - 1));
      cut_count[streams[s].cut]++;
    end
    packets_left--;
  endtask

  // The next descriptor, round robin over the streams
  task automatic next_descriptor(output bit found, output rsf_pkt_desc_t item, output bit bad_read);
    found = 1'b0;
    item = '0;
    bad_read = 1'b0;
    for (int k = 0; k < STREAMS; k++) begin
      int s = (turn + k) % STREAMS;
      bit [1023:0] cell_bits;
      int row;
      int index;
      int seq;
      int bad_kind;
      if (!streams[s].busy && packets_left > 0 && generating && slot_now() >= streams[s].resume_slot)
        start_packet(s);
      if (!streams[s].busy || free_rows.size() == 0) continue;

      index = streams[s].next;
      if (streams[s].repeat_pending) index = streams[s].next - 1;
      if (streams[s].cut == CUT_SKIP && index == streams[s].cut_cell && !streams[s].repeat_pending) begin
        streams[s].next++;
        index++;
        if (!streams[s].mcast) stamp_next[streams[s].src][streams[s].cls]++;
      end
      if (streams[s].cut == CUT_STOP && index == streams[s].cut_cell && streams[s].cut_cell > 0) begin
        streams[s].busy = 1'b0;
        streams[s].resume_slot = slot_now() + longint'(16 * (ctrl_timeout + 1) + 140);
        continue;
      end
      if (index >= streams[s].cells) begin
        streams[s].busy = 1'b0;
        continue;
      end

      pkt_seg_cell(streams[s].id, index, cell_bits);
      bad_read = 1'b0;
      item = '0;
      if (index == streams[s].cut_cell && !streams[s].repeat_pending)
        case (streams[s].cut)
          CUT_INDEX: cell_bits[55:48] = 8'(PACKET_CELLS + pkt_random(256 - PACKET_CELLS));
          CUT_ERROR: item.error = 1'b1;
          CUT_ABORTED: cell_bits[64] = 1'b1;
          CUT_BAD_READ: begin
            bad_read = 1'b1;
            bad_kind = 1 + pkt_random(3);
          end
          default: ;
        endcase

      row = free_rows.pop_front();
      row_cell[row] = cell_bits;
      if (streams[s].mcast) begin
        seq = pkt_random(65536);
      end else begin
        if (!streams[s].repeat_pending) stamp_next[streams[s].src][streams[s].cls]++;
        seq = stamp_next[streams[s].src][streams[s].cls] - 1;
      end
      row_tag[row] = make_tag(streams[s].src, streams[s].cls, streams[s].mcast, seq);
      row_bad[row] = bad_read ? bad_kind : 0;
      item.addr = CELL_ADDR_W'(row);
      item.tag = rsf_tag_t'(row_tag[row]);
      item.seg = rsf_seg_info_t'(cell_bits[111:32]);

      if (streams[s].repeat_pending) begin
        streams[s].repeat_pending = 1'b0;
      end else begin
        streams[s].next = index + 1;
        if (streams[s].cut == CUT_TWICE && index == streams[s].cut_cell) streams[s].repeat_pending = 1'b1;
      end
      if (streams[s].next >= streams[s].cells && !streams[s].repeat_pending) streams[s].busy = 1'b0;
      turn = (s + 1) % STREAMS;
      found = 1'b1;
      break;
    end
  endtask

  function automatic bit streams_idle();
    for (int s = 0; s < STREAMS; s++) if (streams[s].busy) return 1'b0;
    return packets_left == 0;
  endfunction

  // ---------------------------------------------------------------- OUTPUT BUFFER SIDE
  int ctrl_timeout = 1024;
  int read_percent = 100;
  int ready_percent = 100;
  bit desc_bad_read;

  typedef struct {
    logic [BEAT_W-1:0] data;
    logic [SIDE_W-1:0] side;
    bit first;
    bit last;
    longint due;
  } beat_t;

  beat_t beats[$];
  bit read_slot_used = 1'b0;
  int read_phase = PORT % 4;
  // A read takes 9 to 12 cycles to its first beat, as a queue-head read of the output buffer
  int read_latency = 9;
  longint descriptors = 0;
  longint reads = 0;
  longint releases = 0;
  longint line_beats = 0;
  int reads_waiting = 0;  // reads taken whose first beat has not been taken
  int reads_waiting_max = 0;

  always @(posedge clk) begin
    if (active && !rst_n) begin
      reads_waiting = 0;
      desc_valid <= 1'b0;
      beat_valid <= 1'b0;
      read_ready <= 1'b0;
      release_ready <= 1'b0;
    end else if (active) begin
      if (desc_ready && phase != 2'd0) fail($sformatf("desc_ready_o high in phase %0d", phase));
      if (desc_valid && desc_ready) begin
        void'(pkt_ra_desc(int'(desc.addr), row_cell[desc.addr], int'(desc.tag.src_port),
                          int'(desc.tag.cls), int'(desc.tag.mcast), int'(desc.error),
                          int'(desc_bad_read), int'(desc.tag.seq), int'(desc.tag.epoch), slot_now()));
        descriptors++;
      end
      if (!desc_valid || desc_ready) begin
        // verilator lint_off UNUSEDSIGNAL
        rsf_pkt_desc_t item;
        // verilator lint_on UNUSEDSIGNAL
        bit bad_read;
        bit found;
        next_descriptor(found, item, bad_read);
        if (found) begin
          desc_valid <= 1'b1;
          desc <= item;
          desc_bad_read = bad_read;
        end else begin
          desc_valid <= 1'b0;
          desc <= rsf_pkt_desc_t'($bits(rsf_pkt_desc_t)'({5{$urandom()}}));
        end
      end

      // One read and one release a slot at most, as the output buffer takes them
      if (read_valid && read_ready) begin
        int row;
        logic [31:0] crc;
        rsf_tag_t read_tag;
        longint due;
        row = int'(read_addr[ADDR_W-1:0]);
        read_tag = rsf_tag_t'(row_tag[row]);
        if (row_bad[row] == 2) read_tag.dest_ports[PORT%N] = 1'b0;
        if (row_bad[row] == 3) read_tag.dest_om = MOD_W'((PORT / N + 1) % CFG.modules);
        crc = cell_crc(SIDE_W'(read_tag), row_cell[row]);
        if (row_bad[row] == 1) crc = ~crc;
        due = cycle + longint'(read_latency + pkt_random(4));
        pkt_ra_read(row, slot_now());
        for (int b = 0; b < 4; b++) begin
          beat_t beat;
          beat.data = row_cell[row][256*b+:256];
          beat.side = b == 0 ? SIDE_W'(read_tag) : b == 3 ? SIDE_W'(crc) : '0;
          beat.first = b == 0;
          beat.last = b == 3;
          beat.due = due;
          beats.push_back(beat);
        end
        free_rows.push_back(row);
        reads++;
      end
      if (release_valid && release_ready) begin
        pkt_ra_release(int'(release_addr[ADDR_W-1:0]));
        free_rows.push_back(int'(release_addr[ADDR_W-1:0]));
        releases++;
      end
      // The output buffer takes one read a slot, in the port's own phase or, with
      // +read_phase=-1, in any phase
      if (phase == 2'd3) read_slot_used = 1'b0;
      if (read_valid && read_ready) read_slot_used = 1'b1;
      if (read_phase < 0)
        read_ready <= !read_slot_used && !(read_valid && read_ready) && pkt_random(100) < read_percent;
      else read_ready <= int'(phase + 2'd1) == read_phase && pkt_random(100) < read_percent;
      release_ready <= phase == 2'd2 && pkt_random(100) < read_percent;

      if (read_valid && read_ready) reads_waiting++;
      if (beat_valid && beat_ready && beats[0].first) reads_waiting--;
      if (reads_waiting > reads_waiting_max) reads_waiting_max = reads_waiting;
      if (reads_waiting > MAX_READS_WAITING)
        fail($sformatf("%0d reads taken whose cells have not arrived", reads_waiting));

      if (beat_valid && beat_ready) void'(beats.pop_front());
      if (beats.size() > 0 && beats[0].due <= cycle + 1) begin
        beat_valid <= 1'b1;
        beat_data  <= beats[0].data;
        beat_side  <= beats[0].side;
        beat_last  <= beats[0].last;
      end else begin
        beat_valid <= 1'b0;
        beat_data  <= {8{$urandom()}};
        beat_side  <= {$urandom(), $urandom()};
        beat_last  <= 1'($urandom());
      end

      if (phase == 2'd0) pkt_ra_sweep(slot_now());
    end
  end

  // ---------------------------------------------------------------- LINE CARD
  logic [PKT_BEAT_W-1:0] held_data;
  logic [PKT_KEEP_W-1:0] held_keep;
  logic [PKT_TUSER_OUT_W-1:0] held_user;
  logic held_last;
  bit held = 1'b0;

  // Stall reference: phase 0 cycles of one unbroken wait, declared in the (S + 1)th
  int stall_slots = 0;
  int stall_count = 0;
  bit stall_ref = 1'b0;
  longint stall_edges = 0;  // changes of stall_ref
  int hold_left = 0;
  bit line_open = 1'b0;  // the end of a run keeps tready high
  bit measuring = 1'b0;
  longint rate_cycles = 0;
  longint rate_beats = 0;
  longint rate_descriptors = 0;
  longint rate_refused = 0;  // descriptors waiting in a phase 0
  longint rate_reads = 0;
  longint rate_read_waits = 0;

  always @(posedge clk) begin
    if (active) begin
      if (rst_n && stalled !== stall_ref)
        fail($sformatf("stalled_o is %0d, the stall rule gives %0d", stalled, stall_ref));
      if (!rst_n || tready) begin
        if (stall_ref) stall_edges++;
        stall_ref = 1'b0;
        stall_count = 0;
      end else if (tvalid) begin
        if (phase == 2'd0) begin
          stall_count++;
          if (stall_slots != 0 && stall_count == stall_slots + 1 && !stall_ref) begin
            stall_ref = 1'b1;
            stall_edges++;
            pkt_ra_count_stall();
          end
        end
      end else begin
        stall_count = 0;
      end

      if (!rst_n && (tvalid || desc_ready || read_valid || release_valid))
        fail("a handshake output high in reset");
      if (rst_n && tvalid && tuser[PKT_TUSER_OUT_W-1] && !tlast) fail("error bit on a beat without tlast");
      if (rst_n && held && (!tvalid || tdata != held_data || tkeep != held_keep || tuser != held_user ||
                            tlast != held_last))
        fail("line beat changed before it was taken");
      held = rst_n && tvalid && !tready;
      held_data = tdata;
      held_keep = tkeep;
      held_user = tuser;
      held_last = tlast;
      if (rst_n && tvalid && tready) begin
        pkt_ra_line_beat(tdata, int'(tkeep), tlast, int'(tuser));
        line_beats++;
      end
      if (measuring) begin
        rate_cycles++;
        if (rst_n && tvalid && tready) rate_beats++;
        if (desc_valid && desc_ready) rate_descriptors++;
        if (desc_valid && !desc_ready && phase == 2'd0) rate_refused++;
        if (read_valid && read_ready) rate_reads++;
        if (read_valid && !read_ready) rate_read_waits++;
      end
      if (hold_left > 0) hold_left--;
      else if (stall_slots != 0 && !line_open && pkt_random(3000) == 0)
        hold_left = 4 * stall_slots * (1 + pkt_random(6));
      tready <= line_open || (hold_left == 0 && (ready_percent >= 100 || pkt_random(100) < ready_percent));
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  task automatic write_settings(int timeout_units, int partial_max);
    logic [31:0] value;
    bit error;
    access(1'b1, 'h40, 32'(timeout_units), value, error);
    access(1'b1, 'h44, 32'(partial_max), value, error);
    access(1'b0, 'h40, 32'h0, value, error);
    if (error || value != 32'(timeout_units)) fail($sformatf("TIMEOUT reads %0d", value));
    access(1'b0, 'h44, 32'h0, value, error);
    if (error || value != 32'(partial_max)) fail($sformatf("PARTIAL_MAX reads %0d", value));
    pkt_ra_settings(timeout_units, partial_max);
    ctrl_timeout = timeout_units;
  endtask

  // Every counter against the model, then cleared by a write. The unit is idle by then, so
  // the counter must read zero after it.
  task automatic check_counters();
    logic [31:0] value;
    bit error;
    for (int c = 0; c < RA_COUNTERS; c++) begin
      if (c == RA_STATUS || c == RA_STATUS + 1) continue;
      access(1'b0, 4 * c, 32'h0, value, error);
      if (error) fail($sformatf("%s answered error", ra_counter_e'(c)));
      if (longint'(value) != pkt_ra_counter(c))
        fail($sformatf("%s reads %0d, expected %0d", ra_counter_e'(c), value, pkt_ra_counter(c)));
      access(1'b1, 4 * c, $urandom(), value, error);
      access(1'b0, 4 * c, 32'h0, value, error);
      if (error || value != 0) fail($sformatf("%s reads %0d after a write", ra_counter_e'(c), value));
    end
    access(1'b0, 'h28, 32'h0, value, error);
    if (error || int'(value[27:16]) != pkt_ra_partial())
      fail($sformatf("STATUS partial count %0d, expected %0d", value[27:16], pkt_ra_partial()));
    if (value[0] != stalled) fail($sformatf("STATUS stalled bit %0d with stalled_o %0d", value[0], stalled));
    for (int offset = 'h2c; offset < 256; offset += 4) begin
      if (offset == 'h30 || offset == 'h34 || offset == 'h40 || offset == 'h44) continue;
      access(1'b0, offset, 32'h0, value, error);
      if (!error) fail($sformatf("unmapped offset %0h did not answer error", offset));
    end
    $display("  %s: %0d descriptors, %0d reads, %0d releases, %0d line beats, at most %0d reads waiting",
             BUILD, descriptors, reads, releases, line_beats, reads_waiting_max);
    $display("  %s: packets %0d, missing %0d, duplicate %0d, index %0d, error %0d, timeout %0d, partial %0d, aborted %0d",
             BUILD, pkt_ra_counter(RA_PACKETS), pkt_ra_counter(RA_MISSING),
             pkt_ra_counter(RA_DUPLICATE), pkt_ra_counter(RA_INDEX), pkt_ra_counter(RA_ERROR),
             pkt_ra_counter(RA_TIMEOUT), pkt_ra_counter(RA_PARTIAL), pkt_ra_counter(RA_ABORTED));
    $display("  %s: stall discards %0d, stalls %0d, lost %0d, reordered %0d", BUILD,
             pkt_ra_counter(RA_STALL_DISCARDS), pkt_ra_counter(RA_STALLS), pkt_ra_counter(RA_LOST),
             pkt_ra_counter(RA_REORDERED));
  endtask

  task automatic check_reset_values();
    logic [31:0] value;
    bit error;
    access(1'b0, 4 * RA_PACKETS, 32'h0, value, error);
    if (error || value != 0) fail($sformatf("PACKETS reads %0d after reset", value));
    access(1'b0, 'h40, 32'h0, value, error);
    if (error || value != 32'(TIMEOUT_RESET)) fail($sformatf("TIMEOUT reads %0d after reset", value));
    access(1'b0, 'h44, 32'h0, value, error);
    if (error || value != 32'(PARTIAL_MAX_RESET)) fail($sformatf("PARTIAL_MAX reads %0d after reset", value));
  endtask

  // STATUS bit 0 read during a stall. A read is judged only when the stall lasted from the
  // request to the answer.
  bit stall_status_read = 1'b0;
  bit stall_status_stop = 1'b0;
  bit stall_status_busy = 1'b0;

  task automatic check_stall_status();
    logic [31:0] value;
    bit error;
    while (!stall_status_read && !stall_status_stop) begin
      longint stalls_before;
      wait (stall_ref || stall_status_stop);
      if (stall_status_stop) break;
      stall_status_busy = 1'b1;
      stalls_before = stall_edges;
      access(1'b0, 'h28, 32'h0, value, error);
      stall_status_busy = 1'b0;
      if (!stall_ref || stall_edges != stalls_before) continue;
      if (error || !value[0]) fail($sformatf("STATUS reads %0h while the port is stalled", value));
      stall_status_read = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  task automatic clear_rows();
    free_rows.delete();
    for (int r = 0; r < ROWS; r++) free_rows.push_back(r);
    beats.delete();
    for (int s = 0; s < STREAMS; s++) begin
      streams[s].busy = 1'b0;
      streams[s].resume_slot = 0;
    end
  endtask

  task automatic run_packets(int count);
    int waited = 0;
    packets_left = count;
    generating = 1'b1;
    while (!streams_idle() && waited < 400 * count + 20000) begin
      @(posedge clk);
      waited++;
    end
    generating = 1'b0;

    // Rows of packets left open stay held, so the unit owes nothing once all else is out
    waited = 0;
    while ((pkt_ra_busy() != 0 || desc_valid) && waited < 20000 + 40 * PACKET_CELLS * count) begin
      @(posedge clk);
      waited++;
    end
    repeat (64) @(posedge clk);
    if (stall_slots != 0) begin
      line_open = 1'b1;
      repeat (4000) @(posedge clk);
      pkt_ra_stall_flush();
      line_open = 1'b0;
    end
    if (pkt_ra_busy() != 0) fail($sformatf("unit still owes %0d reads, releases or packets", pkt_ra_busy()));
  endtask

  task automatic reset_for(int cycles);
    #0.3 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    clear_rows();
    pkt_ra_init(PORT, CFG.modules, PACKET_CELLS, ROWS);
    ctrl_timeout = 1024;
    rst_n = 1'b1;
  endtask

  initial begin
    automatic string mode = "clean";
    automatic int packets;
    if (build_chosen()) begin
      void'($value$plusargs("cuts=%d", cut_percent));
      void'($value$plusargs("ready=%d", ready_percent));
      void'($value$plusargs("reads=%d", read_percent));
      void'($value$plusargs("mode=%s", mode));
      void'($value$plusargs("min=%d", size_min));
      void'($value$plusargs("read_phase=%d", read_phase));
      void'($value$plusargs("read_latency=%d", read_latency));
      void'($value$plusargs("max=%d", size_max));
      start_run(packets);
      pkt_set_class_map(CLASS_MAP);
      reset_for(5);
      check_reset_values();

      case (mode)
        "timeout": begin
          write_settings(4, pkt_partial_max(CFG));
          stop_cuts = 1'b1;
          run_packets(packets);
          repeat (4 * (16 * 5 + 140)) @(posedge clk);
          pkt_ra_sweep(slot_now());
          run_packets(0);
        end
        // One beat a cycle on the line carries 57.6 Gb/s, so 50 Gb/s needs 50 / 57.6 of the
        // cycles once the first packets are out.
        "rate": begin
          packets_left = packets;
          generating = 1'b1;
          wait (line_beats >= 200);
          measuring = 1'b1;
          wait (packets_left == 0);
          measuring = 1'b0;
          run_packets(0);
          $display("  %s: %0d beats in %0d cycles for packets of %0d to %0d bytes", BUILD, rate_beats,
                   rate_cycles, size_min, size_max);
          $display("  %s: %0d descriptors (%0d waited in phase 0), %0d reads (%0d cycles waited)", BUILD,
                   rate_descriptors, rate_refused, rate_reads, rate_read_waits);
          if (rate_cycles == 0 || real'(rate_beats) / real'(rate_cycles) < 50.0 / 57.6)
            fail($sformatf("line carries %0d beats in %0d cycles, below 50 Gb/s", rate_beats, rate_cycles));
        end
        "stall": begin
          stall_slots = 6;
          ctrl.stall_slots = 16'(stall_slots);
          pkt_ra_stall_tolerant(1);
          fork
            check_stall_status();
          join_none
          run_packets(packets);
          stall_status_stop = 1'b1;
          wait (!stall_status_busy);
          if (!stall_status_read) fail("no stall lasted through a STATUS read");
        end
        "partial": begin
          write_settings(1024, 3 * PACKET_CELLS / 2);
          run_packets(packets);
        end
        "reset": begin
          run_packets(packets / 2);
          packets_left = packets / 2;
          generating = 1'b1;
          repeat (300 + pkt_random(300)) @(posedge clk);
          generating = 1'b0;
          reset_for(4);
          check_reset_values();
          run_packets(packets / 2);
        end
        default: run_packets(packets);
      endcase

      check_counters();
      if (pkt_ra_finish() != 0) fail("rows left without a read or release");
      if (pkt_errors() != 0) fail($sformatf("%0d model errors", pkt_errors()));
      if (pkt_ra_counter(RA_PACKETS) == 0) fail("no packet left on the line");
      for (int c = 1; c < CUTS; c++)
        if (cut_count[c] != 0) $display("  %s: %0d packets cut by %s", BUILD, cut_count[c], cut_e'(c));
      finish_run();
    end else begin
      #0.1 rst_n = 1'b0;
    end
  end

endmodule
