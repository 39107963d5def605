// Reassembly bench for one build: a row store in place of the output buffer and a reference of the
// context rules, with cells lost, repeated, mislabelled, flagged and corrupted.
module pkt_reassembly_bench #(
    parameter rsf_pkg::rsf_cfg_t CFG = rsf_pkg::RSF_CFG_FULL,
    parameter int PORT_UT = 0,
    parameter string BUILD = "full"
);
  import rsf_pkg::*;

  import "DPI-C" function int pkt_crc32(
    input bit [63:0] tag,
    input bit [1023:0] cell_bytes
  );

  localparam int ROWS = CFG.ob_cells;
  localparam int N = CFG.ports_per_module;
  localparam int MAX_BYTES = (BUILD == "full") ? 9216 : 1024;
  localparam int MAX_CELLS = (MAX_BYTES + 111) / 112;
  localparam int CONTEXTS = 128;
  localparam int ACTIVE_LIMIT = 6;

  // Counter offsets
  localparam int R_PACKETS = 0;
  localparam int R_MISSING = 1;
  localparam int R_DUPLICATE = 2;
  localparam int R_INDEX = 3;
  localparam int R_ERROR = 4;
  localparam int R_TIMEOUT = 5;
  localparam int R_PARTIAL = 6;
  localparam int R_ABORTED = 7;
  localparam int R_STALL = 8;
  localparam int R_STALLS = 9;

  typedef enum int {
    FAULT_NONE,
    FAULT_MISSING,
    FAULT_DUPLICATE,
    FAULT_INDEX,
    FAULT_LENGTH,
    FAULT_ERROR,
    FAULT_ABORT,
    FAULT_CORRUPT,
    FAULT_TAIL,
    FAULT_ROUTE
  } fault_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic active = 1'b0;
  bit started = 1'b0;
  logic [1:0] phase = '0;

  rsf_ctrl_t ctrl = '0;
  logic desc_valid = 1'b0;
  logic desc_ready;
  rsf_pkt_desc_t desc = '0;
  logic read_valid;
  logic read_ready = 1'b0;
  logic [CELL_ADDR_W-1:0] read_addr;
  logic release_valid;
  logic release_ready = 1'b0;
  logic [CELL_ADDR_W-1:0] release_addr;
  logic beat_valid = 1'b0;
  logic beat_ready;
  logic [255:0] beat_data = '0;
  logic [63:0] beat_side = '0;
  logic beat_last = 1'b0;
  logic [127:0] m_tdata;
  logic [15:0] m_tkeep;
  logic m_tvalid;
  logic m_tlast;
  logic [8:0] m_tuser;
  logic m_tready = 1'b0;
  logic stalled;
  rsf_reg_req_t reg_req = '0;
  rsf_reg_rsp_t reg_rsp;

  rsf_pkt_reassembly #(
      .CFG(CFG)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .port_index_i   (6'(PORT_UT)),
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
      .m_axis_tdata_o (m_tdata),
      .m_axis_tkeep_o (m_tkeep),
      .m_axis_tvalid_o(m_tvalid),
      .m_axis_tlast_o (m_tlast),
      .m_axis_tuser_o (m_tuser),
      .m_axis_tready_i(m_tready),
      .stalled_o      (stalled),
      .reg_req_i      (reg_req),
      .reg_rsp_o      (reg_rsp)
  );

  always #1 clk = active ? ~clk : 1'b0;

  always @(posedge clk) begin
    if (!rst_n) phase <= '0;
    else phase <= phase + 1'b1;
  end

  int errors;

  task automatic fail(string message);
    errors++;
    if (errors <= 12) $display("TEST FAILED: %s %s", BUILD, message);
  endtask

  // ---------------------------------------------------------------- ROW STORE
  logic [1023:0] row_cell[ROWS];
  logic [63:0] row_tag[ROWS];
  logic [31:0] row_crc[ROWS];
  bit row_held[ROWS];
  int free_rows[$];
  int reads_pending[$];
  longint cycle;
  longint reads_due[$];  // cycle from which the first beat of each read may come
  int read_phase = -1;  // like the output buffer, take reads in one phase a slot

  task automatic free_row(int row, string how);
    if (!row_held[row]) fail($sformatf("%s of row %0d that is not held", how, row));
    row_held[row] = 1'b0;
    free_rows.push_back(row);
  endtask

  int busy_percent = 80;
  int stall_run;
  int line_pause;  // cycles left in a pause of the line card
  bit line_hold;  // the line card holds tready low

  always @(negedge clk) begin
    read_ready <= ($urandom_range(99, 0) < busy_percent)
        && (read_phase < 0 || 32'(phase) == read_phase);
    release_ready <= $urandom_range(99, 0) < busy_percent;
    if (stall_run != 0 && line_pause == 0 && $urandom_range(2999, 0) == 0) line_pause = 200 + $urandom_range(400, 0);
    if (line_pause != 0) line_pause--;
    m_tready <= !line_hold && (line_pause == 0) && ($urandom_range(99, 0) < busy_percent);
  end

  always @(posedge clk) begin
    if (started && rst_n) begin
      if (read_valid && read_ready) begin
        if (!row_held[read_addr]) fail($sformatf("read of row %0d that is not held", read_addr));
        reads_pending.push_back(int'(read_addr));
        reads_due.push_back(cycle + ((read_phase < 0) ? 0 : $urandom_range(11, 6)));
      end
      if (release_valid && release_ready) free_row(int'(release_addr), "release");
    end
  end

  // Beats of the rows read, in request order
  int stream_row = -1;
  int stream_beat;

  always @(negedge clk) begin
    if (started && rst_n) begin
      if (stream_row < 0 && reads_pending.size() != 0 && cycle >= reads_due[0]
          && $urandom_range(99, 0) < busy_percent) begin
        void'(reads_due.pop_front());
        stream_row = reads_pending.pop_front();
        stream_beat = 0;
      end
      if (stream_row >= 0) begin
        beat_valid = 1'b1;
        beat_data = row_cell[stream_row][256*stream_beat+:256];
        beat_side = (stream_beat == 0) ? row_tag[stream_row]
            : (stream_beat == 3) ? 64'(row_crc[stream_row]) : '0;
        beat_last = stream_beat == 3;
      end else begin
        beat_valid = 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && beat_valid && beat_ready) begin
      if (stream_beat == 3) begin
        free_row(stream_row, "read");
        stream_row = -1;
      end else begin
        stream_beat++;
      end
    end
  end

  // ---------------------------------------------------------------- REFERENCE
  typedef struct {
    int src;
    int cls;
    bit mcast;
    bit error;
    byte data[$];
  } packet_t;

  typedef enum int {
    CTX_IDLE,
    CTX_OPEN,
    CTX_DROP
  } context_state_e;

  typedef struct {
    context_state_e state;
    int packet;
    int next_index;
    int rows[$];
  } context_t;

  context_t contexts[CONTEXTS];
  packet_t expected_q[2][$];
  int expected_count[10];
  int partial;
  int partial_max;
  bit sequence_valid[CONTEXTS];
  int sequence_expected[CONTEXTS];
  int next_stamp[CONTEXTS];
  longint expected_lost;
  int expected_reordered;

  function automatic int release_chain(int context_index);
    int cells = contexts[context_index].rows.size();
    contexts[context_index].rows.delete();
    return cells;
  endfunction

  // A cell fails at the send stage on its CRC or when its tag does not name this port.
  function automatic bit cell_fails(int row);
    return row_crc[row] != 32'(pkt_crc32(row_tag[row], row_cell[row]))
        || row_tag[row][8:6] != 3'(PORT_UT / N) || !row_tag[row][9+PORT_UT%N];
  endfunction

  // A complete packet as the line card must see it: the payload up to the first failing cell.
  task automatic complete_packet(int context_index, int mcast);
    packet_t packet;
    int rows[$];
    int last_bytes;
    rows = contexts[context_index].rows;
    contexts[context_index].rows.delete();
    packet.src = context_index % 64;
    packet.cls = context_index / 64;
    packet.mcast = mcast[0];
    packet.error = 1'b0;
    if (cell_fails(rows[0])) begin
      expected_count[R_ERROR]++;
      return;
    end
    foreach (rows[c]) begin
      if (cell_fails(rows[c])) begin
        packet.error = 1'b1;
        break;
      end
      last_bytes = (c == rows.size() - 1) ? int'(row_cell[rows[c]][63:57]) : 112;
      for (int b = 0; b < last_bytes; b++) packet.data.push_back(row_cell[rows[c]][128+8*b+:8]);
    end
    if (packet.error) expected_count[R_ABORTED]++;
    else expected_count[R_PACKETS]++;
    expected_q[packet.cls].push_back(packet);
  endtask

  // The context rules of the unit section, applied to one descriptor in arrival order.
  task automatic reference_descriptor(int row, bit error);
    int context_index;
    int packet_number;
    int index;
    bit last;
    int last_bytes;
    bit aborted;
    bit bad;
    bit fresh;
    int mcast;
    int partial_before;
    partial_before = partial;
    context_index = {row_tag[row][17], row_tag[row][5:0]};
    packet_number = int'(row_cell[row][47:32]);
    index = int'(row_cell[row][55:48]);
    last = row_cell[row][56];
    last_bytes = int'(row_cell[row][63:57]);
    aborted = row_cell[row][64];
    mcast = int'(row_tag[row][18]);
    // Unicast stamps, as the cell variant's egress port checks them
    if (!error && !mcast[0]) begin
      automatic int stamp = int'(row_tag[row][38:23]);
      automatic int distance = (stamp - sequence_expected[context_index]) & 16'hffff;
      if (!sequence_valid[context_index] || distance == 0) begin
        sequence_valid[context_index] = 1'b1;
        sequence_expected[context_index] = (stamp + 1) & 16'hffff;
      end else if (distance < 32768) begin
        expected_lost += distance;
        sequence_expected[context_index] = (stamp + 1) & 16'hffff;
      end else begin
        expected_reordered++;
      end
    end

    bad = index >= MAX_CELLS || (last && (last_bytes == 0 || last_bytes > 112))
        || (last && index == 0 && last_bytes < 64);
    fresh = 1'b0;

    if (contexts[context_index].state == CTX_DROP
        && contexts[context_index].packet == packet_number) begin
      if (last) contexts[context_index].state = CTX_IDLE;
    end else if (contexts[context_index].state == CTX_OPEN
                 && contexts[context_index].packet == packet_number && (error || aborted || bad)) begin
      if (error || aborted) expected_count[R_ERROR]++;
      else expected_count[R_INDEX]++;
      partial -= release_chain(context_index);
      contexts[context_index].state = last ? CTX_IDLE : CTX_DROP;
    end else if (contexts[context_index].state == CTX_OPEN
                 && contexts[context_index].packet == packet_number) begin
      if (index == contexts[context_index].next_index) begin
        if (last) begin
          partial -= contexts[context_index].rows.size();
          contexts[context_index].rows.push_back(row);
          complete_packet(context_index, mcast);
          contexts[context_index].state = CTX_IDLE;
        end else if (partial_before >= partial_max) begin
          expected_count[R_PARTIAL]++;
          partial -= release_chain(context_index);
          contexts[context_index].state = CTX_DROP;
        end else begin
          contexts[context_index].rows.push_back(row);
          contexts[context_index].next_index++;
          partial++;
        end
      end else begin
        if (index < contexts[context_index].next_index) expected_count[R_DUPLICATE]++;
        else expected_count[R_MISSING]++;
        partial -= release_chain(context_index);
        contexts[context_index].state = last ? CTX_IDLE : CTX_DROP;
      end
    end else begin
      if (contexts[context_index].state == CTX_OPEN) begin
        expected_count[R_MISSING]++;
        partial -= release_chain(context_index);
      end
      fresh = 1'b1;
    end

    if (fresh) begin
      contexts[context_index].packet = packet_number;
      if (error || aborted || bad) begin
        if (error || aborted) expected_count[R_ERROR]++;
        else expected_count[R_INDEX]++;
        contexts[context_index].state = last ? CTX_IDLE : CTX_DROP;
      end else if (index == 0 && last) begin
        contexts[context_index].rows.push_back(row);
        complete_packet(context_index, mcast);
        contexts[context_index].state = CTX_IDLE;
      end else if (index == 0 && partial_before < partial_max) begin
        contexts[context_index].rows.delete();
        contexts[context_index].rows.push_back(row);
        contexts[context_index].state = CTX_OPEN;
        contexts[context_index].next_index = 1;
        partial++;
      end else begin
        if (index == 0) expected_count[R_PARTIAL]++;
        else expected_count[R_MISSING]++;
        contexts[context_index].state = last ? CTX_IDLE : CTX_DROP;
      end
    end
  endtask

  // A sync marker moves a known stamp context forward to its stamp and touches nothing else.
  task automatic reference_marker(int row);
    int context_index;
    int stamp;
    int distance;
    context_index = {row_tag[row][17], row_tag[row][5:0]};
    stamp = int'(row_tag[row][38:23]);
    distance = (stamp - sequence_expected[context_index]) & 16'hffff;
    if (sequence_valid[context_index] && distance != 0 && distance < 32768) begin
      expected_lost += distance;
      sequence_expected[context_index] = stamp;
    end
  endtask

  // ---------------------------------------------------------------- DESCRIPTORS
  rsf_pkt_desc_t desc_q[$];

  always @(negedge clk) begin
    if (desc_q.size() != 0 && $urandom_range(99, 0) < busy_percent + 10) begin
      desc_valid <= 1'b1;
      desc <= desc_q[0];
    end else if (!(desc_valid && !desc_ready)) begin
      desc_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (started && rst_n && desc_valid && desc_ready) void'(desc_q.pop_front());
  end

  // Places one cell in a free row and queues its descriptor.
  task automatic emit_cell(int src, int cls, bit mcast, int packet_number, int index, bit last,
                           int last_bytes, bit aborted, byte payload[], int offset, bit error,
                           bit corrupt, int stamp, bit misroute);
    int row;
    logic [1023:0] cell_data;
    logic [63:0] tag;
    rsf_pkt_desc_t entry;
    while (free_rows.size() == 0) @(negedge clk);
    row = free_rows.pop_front();
    cell_data = '0;
    cell_data[3:0] = 4'h1;
    cell_data[47:32] = 16'(packet_number);
    cell_data[55:48] = 8'(index);
    cell_data[56] = last;
    cell_data[63:57] = 7'(last_bytes);
    cell_data[64] = aborted;
    for (int b = 0; b < 112; b++) begin
      if (offset + b < payload.size()) cell_data[128+8*b+:8] = payload[offset+b];
    end
    tag = '0;
    tag[5:0] = 6'(src);
    tag[8:6] = 3'(PORT_UT / N);
    tag[9+PORT_UT%N] = 1'b1;
    tag[17] = cls[0];
    tag[18] = mcast;
    tag[38:23] = 16'(stamp);
    if (misroute && $urandom_range(1, 0)) tag[8:6] = 3'((PORT_UT / N + 1) % CFG.modules);
    else if (misroute) tag[9+:8] = 8'(1 << ((PORT_UT % N + 1) % N));
    row_cell[row] = cell_data;
    row_tag[row] = tag;
    row_crc[row] = 32'(pkt_crc32(tag, cell_data));
    if (corrupt) row_cell[row][128+$urandom_range(895, 0)] ^= 1'b1;
    row_held[row] = 1'b1;
    entry = '0;
    entry.addr = CELL_ADDR_W'(row);
    entry.tag = rsf_tag_t'(tag);
    entry.seg = rsf_seg_info_t'(cell_data[111:32]);
    entry.error = error;
    desc_q.push_back(entry);
    reference_descriptor(row, error);
    while (desc_q.size() > 4) @(negedge clk);
  endtask

  // Places a sync marker as the output buffer stores it: idle data and a unicast tag. Its
  // descriptor carries header bits 64:32 of the idle data as segment fields.
  task automatic emit_marker(int context_index, int stamp);
    int row;
    logic [63:0] tag;
    rsf_pkt_desc_t entry;
    while (free_rows.size() == 0) @(negedge clk);
    row = free_rows.pop_front();
    tag = '0;
    tag[5:0] = 6'(context_index % 64);
    tag[8:6] = 3'(PORT_UT / N);
    tag[9+PORT_UT%N] = 1'b1;
    tag[17] = 1'(context_index / 64);
    tag[38:23] = 16'(stamp);
    row_cell[row] = {4{IDLE_DATA}};
    row_tag[row] = tag;
    row_crc[row] = 32'(pkt_crc32(tag, row_cell[row]));
    row_held[row] = 1'b1;
    entry = '0;
    entry.addr = CELL_ADDR_W'(row);
    entry.tag = rsf_tag_t'(tag);
    entry.seg = rsf_seg_info_t'({47'b0, IDLE_DATA[64:32]});
    desc_q.push_back(entry);
    reference_marker(row);
    markers_sent++;
    while (desc_q.size() > 4) @(negedge clk);
  endtask

  // A marker for a context of the pool. It carries the stamp of the next cell, sometimes past a
  // gap as after a trailing loss, and the stamp counter does not move for it.
  task automatic random_marker();
    int context_index;
    context_index = context_pool[$urandom_range(context_pool.size() - 1, 0)];
    next_stamp[context_index] = (next_stamp[context_index] + (($urandom_range(3, 0) == 0) ?
        $urandom_range(3, 1) : 0)) % 65536;
    emit_marker(context_index, next_stamp[context_index]);
  endtask

  // A directed case, one descriptor a line:
  //   cell CONTEXT PACKET INDEX LAST LAST_BYTES STAMP
  //   marker CONTEXT STAMP
  task automatic run_case(string path);
    int file;
    int fields;
    string kind;
    string line;
    int context_index;
    int packet_number;
    int index;
    int last;
    int last_bytes;
    int stamp;
    byte payload[];
    file = $fopen(path, "r");
    if (file == 0) begin
      fail($sformatf("case %s cannot be opened", path));
      return;
    end
    payload = new[112 * MAX_CELLS];
    foreach (payload[b]) payload[b] = byte'($urandom);
    while ($fgets(line, file) != 0) begin
      if (line.len() == 0 || line[0] == "#" || line[0] == "\n") continue;
      void'($sscanf(line, "%s", kind));
      if (kind == "marker") begin
        fields = $sscanf(line, "%s %d %d", kind, context_index, packet_number);
      end else begin
        fields = $sscanf(line, "%s %d %d %d %d %d %d", kind, context_index, packet_number, index,
                         last, last_bytes, stamp);
      end
      if (kind == "cell" && fields == 7) begin
        emit_cell(context_index % 64, context_index / 64, 1'b0, packet_number, index, last[0],
                  last_bytes, 1'b0, payload, 112 * index, 1'b0, 1'b0, stamp, 1'b0);
      end else if (kind == "marker" && fields == 3) begin
        emit_marker(context_index, packet_number);
      end else begin
        fail($sformatf("case %s: line not understood: %s", path, line));
      end
    end
    $fclose(file);
  endtask

  // ---------------------------------------------------------------- PACKET SOURCE
  typedef struct {
    int context_index;
    int packet_number;
    bit mcast;
    byte payload[];
    int cells;
    int next;
    fault_e fault;
    int fault_cell;
  } source_t;

  source_t sources[$];
  int packet_numbers[CONTEXTS];
  int context_pool[$];
  int error_percent;
  int fixed_length;
  int marker_percent;
  int markers_sent;

  task automatic start_packet();
    source_t source;
    int length;
    int used[$];
    int pick;
    foreach (sources[s]) used.push_back(sources[s].context_index);
    do pick = context_pool[$urandom_range(context_pool.size() - 1, 0)];
    while (pick inside {used});
    length = $urandom_range(1, 0) ? $urandom_range(400, 64) : $urandom_range(MAX_BYTES, 64);
    if (fixed_length != 0) length = fixed_length;
    source.context_index = pick;
    source.packet_number = packet_numbers[pick];
    packet_numbers[pick] = (packet_numbers[pick] + 1 + $urandom_range(2, 0)) % 65536;
    source.mcast = $urandom_range(3, 0) == 0;
    source.payload = new[length];
    foreach (source.payload[b]) source.payload[b] = byte'($urandom);
    source.cells = (length + 111) / 112;
    source.next = 0;
    source.fault = FAULT_NONE;
    if ($urandom_range(99, 0) < error_percent) source.fault = fault_e'($urandom_range(9, 1));
    source.fault_cell = $urandom_range(source.cells - 1, 0);
    sources.push_back(source);
  endtask

  // Sends the next cell of one open source and returns 1 when the source is done.
  task automatic step_source(int s);
    source_t source;
    int stamp;
    int index;
    bit last;
    int last_bytes;
    bit at_fault;
    int repeat_count;
    source = sources[s];
    index = source.next;
    last = index == source.cells - 1;
    last_bytes = last ? source.payload.size() - 112 * index : 0;
    at_fault = index == source.fault_cell;
    repeat_count = (at_fault && source.fault == FAULT_DUPLICATE) ? 2 : 1;
    if (at_fault && source.fault == FAULT_TAIL) begin
      sources.delete(s);
      return;
    end
    // Multicast stamps are in their own space, so they leave no gap in the unicast ones.
    stamp = next_stamp[source.context_index];
    if (!source.mcast) next_stamp[source.context_index] = (stamp + 1) % 65536;
    if (!(at_fault && source.fault == FAULT_MISSING)) begin
      repeat (repeat_count) begin
        emit_cell(source.context_index % 64, source.context_index / 64, source.mcast,
                  source.packet_number,
                  (at_fault && source.fault == FAULT_INDEX) ? MAX_CELLS + $urandom_range(
                      100, 0) : index, last,
                  (at_fault && last && source.fault == FAULT_LENGTH) ? (
                      $urandom_range(1, 0) ? 0 : $urandom_range(127, 113)) : last_bytes,
                  at_fault && source.fault == FAULT_ABORT, source.payload, 112 * index,
                  at_fault && source.fault == FAULT_ERROR, at_fault && source.fault == FAULT_CORRUPT,
                  stamp, at_fault && source.fault == FAULT_ROUTE);
      end
    end
    if (last) sources.delete(s);
    else sources[s].next++;
  endtask

  // ---------------------------------------------------------------- LINE CARD
  packet_t received;
  bit receiving = 1'b0;
  int packets_seen;
  longint line_first;  // cycles from the first beat to the last one
  longint line_last;
  longint line_beats;

  always @(posedge clk) cycle++;

  always @(posedge clk) begin
    if (started && rst_n && m_tvalid && m_tready) begin
      if (line_beats == 0) line_first = cycle;
      line_last = cycle;
      line_beats++;
      if (!receiving) begin
        received.data.delete();
        received.src = int'(m_tuser[5:0]);
        received.cls = int'(m_tuser[6]);
        received.mcast = m_tuser[7];
        receiving = 1'b1;
      end
      if (m_tuser[7:0] != {received.mcast, 1'(received.cls), 6'(received.src)}) begin
        fail("tuser changed inside a packet");
      end
      if (m_tuser[8] && !m_tlast) fail("error bit without tlast");
      if (!m_tlast && m_tkeep != '1) fail("partial tkeep inside a packet");
      if (m_tkeep[0] == 1'b0 || (m_tkeep & (m_tkeep + 1'b1)) != '0) fail("tkeep not a run");
      for (int b = 0; b < 16; b++) if (m_tkeep[b]) received.data.push_back(m_tdata[8*b+:8]);
      if (m_tlast) begin
        receiving = 1'b0;
        received.error = m_tuser[8];
        packets_seen++;
        check_packet(received);
      end
    end
  end

  // With stalls, packets may be missing from the line (dropped whole) or end early with the
  // error bit after a whole number of cells. Neither may happen without them.
  int skipped;
  int truncated;

  function automatic bit same_packet(packet_t packet, packet_t expected);
    if (packet.src != expected.src || packet.mcast != expected.mcast) return 1'b0;
    if (packet.error && !expected.error && stall_run != 0) begin
      if (packet.data.size() % 112 != 0 || packet.data.size() >= expected.data.size()) return 1'b0;
    end else if (packet.error != expected.error || packet.data.size() != expected.data.size()) begin
      return 1'b0;
    end
    foreach (packet.data[b]) if (packet.data[b] != expected.data[b]) return 1'b0;
    return 1'b1;
  endfunction

  task automatic check_packet(packet_t packet);
    packet_t expected;
    forever begin
      if (expected_q[packet.cls].size() == 0) begin
        fail($sformatf("packet %0d from %0d class %0d bytes %0d error %0d not expected",
                       packets_seen, packet.src, packet.cls, packet.data.size(), packet.error));
        return;
      end
      expected = expected_q[packet.cls].pop_front();
      if (same_packet(packet, expected)) break;
      if (stall_run == 0) begin
        fail($sformatf("packet %0d class %0d: source %0d/%0d mcast %0d/%0d error %0d/%0d bytes %0d/%0d",
                       packets_seen, packet.cls, packet.src, expected.src, packet.mcast,
                       expected.mcast, packet.error, expected.error, packet.data.size(),
                       expected.data.size()));
        return;
      end
      skipped++;
    end
    if (packet.error && !expected.error) truncated++;
  endtask

  // ---------------------------------------------------------------- REGISTERS
  task automatic reg_access(bit write, logic [15:0] address, logic [31:0] wdata,
                            output logic [31:0] data, output bit error);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = address;
    reg_req.wdata = wdata;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.ready) fail("register answer not one cycle after valid");
    data = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic check_counters();
    logic [31:0] value;
    bit error;
    for (int c = 0; c < 10; c++) begin
      reg_access(1'b0, 16'(4 * c), '0, value, error);
      if (error || value != 32'(expected_count[c])) begin
        fail($sformatf("counter 0x%0h read %0d error %0d, expected %0d", 4 * c, value, error,
                       expected_count[c]));
      end
    end
    reg_access(1'b0, 16'h30, '0, value, error);
    if (error || value != 32'(expected_lost)) begin
      fail($sformatf("LOST read %0d, expected %0d", value, expected_lost));
    end
    reg_access(1'b0, 16'h34, '0, value, error);
    if (error || value != 32'(expected_reordered)) begin
      fail($sformatf("REORDERED read %0d, expected %0d", value, expected_reordered));
    end
    reg_access(1'b0, 16'h28, '0, value, error);
    if (error || value[27:16] != 12'(partial)) begin
      fail($sformatf("partial count %0d, expected %0d", value[27:16], partial));
    end
  endtask

  // Waits until every expected packet left and the only rows held are those of open contexts.
  task automatic drain(string when);
    int held;
    int open_rows;
    int wait_cycles = 0;
    do begin
      repeat (64) @(negedge clk);
      wait_cycles += 64;
      held = 0;
      foreach (row_held[r]) held += int'(row_held[r]);
      open_rows = 0;
      foreach (contexts[c]) open_rows += contexts[c].rows.size();
    end while (((stall_run == 0 && expected_q[0].size() + expected_q[1].size() != 0)
                || line_pause != 0 || m_tvalid || held != open_rows
                || desc_q.size() != 0) && wait_cycles < 400000);
    if (stall_run != 0) begin
      skipped += expected_q[0].size() + expected_q[1].size();
      expected_q[0].delete();
      expected_q[1].delete();
    end
    if (expected_q[0].size() + expected_q[1].size() != 0) begin
      fail($sformatf("%s: %0d packets never left", when, expected_q[0].size() + expected_q[1].size()));
    end
    if (held != open_rows) fail($sformatf("%s: %0d rows held, %0d in open packets", when, held,
                                          open_rows));
  endtask

  // ---------------------------------------------------------------- RESET
  // The whole port restarts: the unit forgets every row it held, as the output buffer of the
  // fabric does under the same reset, and a register read is made in the first cycle after it.
  task automatic apply_reset();
    logic [31:0] value;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    desc_q.delete();
    reads_pending.delete();
    reads_due.delete();
    stream_row = -1;
    beat_valid = 1'b0;
    free_rows.delete();
    for (int r = 0; r < ROWS; r++) begin
      row_held[r] = 1'b0;
      free_rows.push_back(r);
    end
    foreach (contexts[c]) begin
      contexts[c].state = CTX_IDLE;
      contexts[c].rows.delete();
      sequence_valid[c] = 1'b0;
    end
    sources.delete();
    expected_q[0].delete();
    expected_q[1].delete();
    foreach (expected_count[c]) expected_count[c] = 0;
    expected_lost = 0;
    expected_reordered = 0;
    partial = 0;
    receiving = 1'b0;
    line_beats = 0;
    rst_n = 1'b1;
    if (m_tvalid || beat_ready || desc_ready) fail("port active in the first cycle after reset");
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = 16'h0;
    @(negedge clk);
    reg_req.valid = 1'b0;
    value = reg_rsp.rdata;
    if (!reg_rsp.ready || reg_rsp.error || value != 0) begin
      fail($sformatf("read in the first cycle after reset: ready %0d error %0d value %0d",
                     reg_rsp.ready, reg_rsp.error, value));
    end
    $display("%s: reset at %0t", BUILD, $time);
  endtask

  // ---------------------------------------------------------------- STALL LIMIT LOWERED
  // A one-cell packet waits on the held line for 60 slots with the limit above the wait, then
  // with detection off. The limit lowered to 2 declares the port in the first phase-0 cycle in
  // which it is in force, once for the wait, and the packet leaves whole when the line takes it.
  task automatic stall_lower();
    int starts[2] = '{100, 0};
    int waited;
    logic [31:0] value;
    bit error;
    error_percent = 0;
    fixed_length = 64;
    foreach (starts[round]) begin
      while (phase != 2'd3) @(negedge clk);
      ctrl.stall_slots = 16'(starts[round]);
      line_hold = 1'b1;
      start_packet();
      while (sources.size() != 0) step_source(0);
      while (!m_tvalid) @(negedge clk);
      waited = 0;
      while (waited < 60) begin
        @(negedge clk);
        if (phase == 2'd0 && m_tvalid && !m_tready) waited++;
      end
      while (phase != 2'd3) @(negedge clk);
      if (stalled) fail($sformatf("stalled after 60 slots with the limit at %0d", starts[round]));
      ctrl.stall_slots = 16'd2;
      @(negedge clk);
      if (stalled) fail("stalled before the phase-0 cycle of the lowered limit");
      @(negedge clk);
      if (!stalled) begin
        fail($sformatf("limit lowered from %0d to 2 after 60 slots: not declared", starts[round]));
      end
      repeat (4 * 12) @(negedge clk);
      expected_count[R_STALLS]++;
      reg_access(1'b0, 16'h24, '0, value, error);
      if (error || value != 32'(expected_count[R_STALLS])) begin
        fail($sformatf("STALLS %0d after the lowered limit, expected %0d", value,
                       expected_count[R_STALLS]));
      end
      reg_access(1'b0, 16'h28, '0, value, error);
      if (error || !value[0]) fail("STATUS does not show the stall");
      line_hold = 1'b0;
      drain("stall lower");
      check_counters();
    end
    ctrl.stall_slots = '0;
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  initial begin
    automatic string build = "full";
    automatic int seed = 1;
    automatic int packets = 100;
    automatic int timeout_run = 0;
    automatic int reset_run = 0;
    automatic int stall_lower_run = 0;
    automatic int reset_at = -1;
    automatic int started_packets = 0;
    automatic string case_path = "";
    automatic logic [31:0] value;
    automatic bit error;

    void'($value$plusargs("build=%s", build));
    if (build == BUILD) begin
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("packets=%d", packets));
      void'($value$plusargs("errors=%d", error_percent));
      void'($value$plusargs("timeout=%d", timeout_run));
      void'($value$plusargs("stall=%d", stall_run));
      void'($value$plusargs("reset=%d", reset_run));
      void'($value$plusargs("stall_lower=%d", stall_lower_run));
      void'($value$plusargs("read_phase=%d", read_phase));
      void'($value$plusargs("length=%d", fixed_length));
      void'($value$plusargs("busy=%d", busy_percent));
      void'($value$plusargs("markers=%d", marker_percent));
      void'($value$plusargs("case=%s", case_path));
      ctrl.stall_slots = 16'(stall_run);
      partial_max = 2 * CFG.modules * MAX_CELLS;
      void'($value$plusargs("partial_max=%d", partial_max));
      process::self().srandom(seed);
      $display("%s build, port %0d, seed %0d, packets %0d, errors %0d%%, partial max %0d", BUILD,
               PORT_UT, seed, packets, error_percent, partial_max);

      for (int r = 0; r < ROWS; r++) free_rows.push_back(r);
      for (int c = 0; c < CONTEXTS; c++) begin
        contexts[c].state = CTX_IDLE;
        packet_numbers[c] = $urandom_range(65535, 0);
        next_stamp[c] = $urandom_range(65535, 0);
      end
      while (context_pool.size() < 10) begin
        automatic int pick = $urandom_range(CONTEXTS - 1, 0);
        if (!(pick inside {context_pool})) context_pool.push_back(pick);
      end

      active = 1'b1;
      repeat (3) @(negedge clk);
      started = 1'b1;
      rst_n = 1'b1;
      @(negedge clk);

      // Reset values, then the timeout off and the partial bound of the run
      reg_access(1'b0, 16'h40, '0, value, error);
      if (error || value != 32'd1024) fail($sformatf("TIMEOUT reset value %0d", value));
      reg_access(1'b0, 16'h44, '0, value, error);
      if (error || value != 32'(2 * CFG.modules * MAX_CELLS)) begin
        fail($sformatf("PARTIAL_MAX reset value %0d", value));
      end
      reg_access(1'b1, 16'h40, '0, value, error);
      reg_access(1'b1, 16'h44, 32'(partial_max), value, error);

      if (case_path != "") begin
        run_case(case_path);
        packets = 0;
      end
      if (reset_run != 0) reset_at = $urandom_range(packets - 1, packets / 4);
      while (started_packets < packets || sources.size() != 0) begin
        if (started_packets == reset_at && sources.size() != 0) begin
          reset_at = -1;
          repeat ($urandom_range(40, 0)) @(negedge clk);
          apply_reset();
          reg_access(1'b1, 16'h40, '0, value, error);
          reg_access(1'b1, 16'h44, 32'(partial_max), value, error);
        end else if (started_packets < packets && sources.size() < ACTIVE_LIMIT
            && (sources.size() == 0 || $urandom_range(3, 0) == 0)) begin
          start_packet();
          started_packets++;
        end else if ($urandom_range(99, 0) < marker_percent) begin
          random_marker();
        end else begin
          step_source($urandom_range(sources.size() - 1, 0));
        end
      end
      drain("traffic");
      if (stall_run != 0) begin
        // The reference cannot tell which packets met a stall, so the line decides the split.
        expected_count[R_STALL] = skipped;
        expected_count[R_PACKETS] -= skipped + truncated;
        expected_count[R_ABORTED] += truncated;
        reg_access(1'b0, 16'h24, '0, value, error);
        expected_count[R_STALLS] = int'(value);
        if (value == 0) fail("no stall was declared");
        $display("%s: %0d packets dropped whole and %0d cut short by stalls", BUILD, skipped,
                 truncated);
      end
      check_counters();
      if (stall_lower_run != 0) stall_lower();

      // Abandoned packets time out once. The contexts stay dropping, so the late cells of those
      // packets are released without a count, and later packets start clean.
      if (timeout_run != 0) begin
        automatic source_t abandoned[$];
        automatic int waited = 0;
        error_percent = 0;
        for (int p = 0; p < 4; p++) begin
          start_packet();
          while (sources[0].cells < 2) begin
            sources.delete(0);
            start_packet();
          end
          step_source(0);
          abandoned.push_back(sources[0]);
          sources.delete(0);
        end
        drain("abandoned");
        reg_access(1'b1, 16'h40, 32'(timeout_run), value, error);
        // Every abandoned packet goes within 16 x (TIMEOUT + 1) + 128 slots, seen as an empty
        // partial count. The timeout is then turned off while the contexts are still dropping.
        do begin
          reg_access(1'b0, 16'h28, '0, value, error);
          waited += 2;
        end while (value[27:16] != 0 && waited < 4 * (16 * (timeout_run + 1) + 140));
        reg_access(1'b1, 16'h40, '0, value, error);
        if (value[27:16] != 0) fail("abandoned packets not timed out within the bound");
        foreach (contexts[c]) begin
          if (contexts[c].state == CTX_OPEN) begin
            expected_count[R_TIMEOUT]++;
            partial -= release_chain(c);
            contexts[c].state = CTX_DROP;
          end else begin
            contexts[c].state = CTX_IDLE;
          end
        end
        drain("timeout");
        check_counters();
        if (expected_count[R_TIMEOUT] == 0) fail("no packet timed out");
        foreach (abandoned[a]) begin
          sources.push_back(abandoned[a]);
          while (sources.size() != 0) step_source(0);
        end
        drain("late cells");
        check_counters();
        for (int p = 0; p < 20; p++) begin
          start_packet();
          while (sources.size() != 0) step_source(0);
        end
        drain("after timeout");
        check_counters();
      end

      if (busy_percent == 100) begin
        // The line must be busy in every cycle but those of the pipeline start.
        $display("%s: %0d beats in %0d cycles on the line", BUILD, line_beats,
                 line_last - line_first + 1);
        if (line_beats * 100 < 99 * (line_last - line_first + 1)) fail("line not kept busy");
      end
      reg_access(1'b0, 16'h2C, '0, value, error);
      if (!error) fail("offset 0x2C answered without error");
      $display("%s: %0d packets on the line, counts %p, lost %0d, reordered %0d, markers %0d",
               BUILD, packets_seen, expected_count, expected_lost, expected_reordered,
               markers_sent);
      if (marker_percent != 0 && markers_sent == 0) fail("no marker was sent");
      if (packets_seen == 0) fail("no packet was checked");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
