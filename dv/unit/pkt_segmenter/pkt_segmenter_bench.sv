// Segmenter bench for one build: random packets and errors against a reference of the cell stream.
module pkt_segmenter_bench #(
    parameter rsf_pkg::rsf_cfg_t CFG = rsf_pkg::RSF_CFG_FULL,
    parameter string BUILD = "full"
);
  import rsf_pkg::*;

  localparam int PORTS = CFG.modules * CFG.ports_per_module;
  localparam int MAX_BYTES = (BUILD == "full") ? 9216 : 1024;
  localparam int CELL_BYTES = 128;

  typedef enum int {
    KIND_GOOD,
    KIND_HEADER,
    KIND_FRAMING,
    KIND_SHORT,
    KIND_LONG
  } kind_e;

  // Counter order of the register window
  localparam int R_PACKETS = 0;
  localparam int R_HEADER = 1;
  localparam int R_FRAMING = 2;
  localparam int R_SHORT = 3;
  localparam int R_LONG = 4;
  localparam int R_ABORT = 5;
  localparam int R_RESTART = 6;
  localparam int REGISTERS = 7;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic active = 1'b0;
  bit started = 1'b0;  // state before the first reset is random

  logic [127:0] s_tdata = '0;
  logic [15:0] s_tkeep = '0;
  logic s_tvalid = 1'b0;
  logic s_tlast = 1'b0;
  logic [9:0] s_tdest = '0;
  logic [3:0] s_tuser = '0;
  logic s_tready;
  logic [255:0] c_tdata;
  logic c_tvalid;
  logic c_tlast;
  logic c_tready;  // as the segmenter rebuilds it from the three below
  logic c_tready_base = 1'b0;
  logic c_tready_bypass = 1'b0;
  logic c_take = 1'b0;
  logic im_reset = 1'b0;
  rsf_reg_req_t reg_req = '0;
  rsf_reg_rsp_t reg_rsp;

  rsf_pkt_segmenter #(
      .CFG(CFG)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axis_tdata_i      (s_tdata),
      .s_axis_tkeep_i      (s_tkeep),
      .s_axis_tvalid_i     (s_tvalid),
      .s_axis_tlast_i      (s_tlast),
      .s_axis_tdest_i      (s_tdest),
      .s_axis_tuser_i      (s_tuser),
      .s_axis_tready_o     (s_tready),
      .cell_tdata_o        (c_tdata),
      .cell_tvalid_o       (c_tvalid),
      .cell_tlast_o        (c_tlast),
      .cell_tready_base_i  (c_tready_base),
      .cell_tready_bypass_i(c_tready_bypass),
      .cell_take_i         (c_take),
      .im_reset_i          (im_reset),
      .reg_req_i           (reg_req),
      .reg_rsp_o           (reg_rsp)
  );

  assign c_tready = c_tready_base || (c_tready_bypass && c_take);

  always #1 clk = active ? ~clk : 1'b0;

  // ---------------------------------------------------------------- REFERENCE
  logic [CELL_BYTES*8-1:0] expected_q[$];
  int expected_count[REGISTERS];
  bit hold_cells;  // the cell port takes nothing, as while the IM is out of service
  bit unexpected_packet;  // the packet is cut by an IM restart and leaves no cell
  int forced_length;
  int number;
  int errors;
  int cells_seen;
  int ready_percent;

  task automatic fail(string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s %s", BUILD, message);
  endtask

  // Cell bytes as the unit section lays them out, built here without the RTL's structs.
  function automatic logic [CELL_BYTES*8-1:0] make_cell(byte packet_bytes[], int index, bit last,
                                                        bit aborted, bit mcast, int tc, int dest,
                                                        int packet_number);
    byte cell_bytes[CELL_BYTES];
    logic [CELL_BYTES*8-1:0] flat;
    int start;
    int last_bytes;
    start = 112 * index;
    last_bytes = (last && !aborted) ? packet_bytes.size() - start : 0;
    foreach (cell_bytes[b]) cell_bytes[b] = 8'h00;
    cell_bytes[0] = byte'({tc[2:0], mcast, 4'h1});
    cell_bytes[1] = byte'(dest[7:0]);
    cell_bytes[2] = byte'(dest[9:8]);
    cell_bytes[4] = byte'(packet_number[7:0]);
    cell_bytes[5] = byte'(packet_number[15:8]);
    cell_bytes[6] = byte'(index);
    cell_bytes[7] = byte'({last_bytes[6:0], last});
    cell_bytes[8] = byte'(aborted);
    for (int b = 0; b < 15; b++) cell_bytes[15] ^= cell_bytes[b];
    if (!aborted) begin
      for (int b = 0; b < 112; b++) begin
        if (start + b < packet_bytes.size()) cell_bytes[16+b] = packet_bytes[start+b];
      end
    end
    foreach (cell_bytes[b]) flat[8*b+:8] = cell_bytes[b];
    return flat;
  endfunction

  // ---------------------------------------------------------------- LINE CARD
  int busy_percent;
  string sizes;
  bit wander;  // tdest and tuser random after the first beat, which the segmenter must ignore

  function automatic int pick_length(kind_e kind, int serial);
    int limits[8];
    limits = '{64, MAX_BYTES, 112, 113, 224, MAX_BYTES - 1, 65, 225};
    if (forced_length != 0) return forced_length;
    unique case (kind)
      KIND_SHORT: return $urandom_range(63, 1);
      KIND_LONG: return $urandom_range(MAX_BYTES + 200, MAX_BYTES + 1);
      default: begin
        if (sizes == "limits") return limits[serial%8];
        if (sizes == "small") return $urandom_range(128, 64);
        if ($urandom_range(1, 0)) return $urandom_range(300, 64);
        return $urandom_range(MAX_BYTES, 64);
      end
    endcase
  endfunction

  task automatic idle_cycles();
    while ($urandom_range(99, 0) >= busy_percent) @(negedge clk);
  endtask

  // Drives one packet. With cut >= 0 it stops after that many beats and returns.
  task automatic send_packet(kind_e kind, int serial, int cut);
    byte packet_bytes[];
    int length;
    int beats;
    int bad_beat;
    bit mcast;
    int tc;
    int dest;
    int sent_cells;
    int error_beat;
    logic [15:0] bad_keep;
    bit took;

    length = pick_length(kind, serial);
    packet_bytes = new[length];
    foreach (packet_bytes[b]) packet_bytes[b] = byte'($urandom);
    beats = (length + 15) / 16;
    mcast = $urandom_range(3, 0) == 0;
    tc = $urandom_range(7, 0);
    dest = mcast ? $urandom_range(1023, 0) : $urandom_range(PORTS - 1, 0);
    if (kind == KIND_HEADER) begin
      mcast = 1'b0;
      dest = $urandom_range(1023, PORTS);
    end
    bad_beat = (kind == KIND_FRAMING) ? $urandom_range(beats, 1) : 0;

    // Expected cells and counts
    error_beat = 0;
    if (kind == KIND_FRAMING) error_beat = bad_beat;
    if (kind == KIND_LONG) error_beat = MAX_BYTES / 16 + 1;
    if (cut < 0 && !unexpected_packet) begin
      unique case (kind)
        KIND_GOOD: begin
          sent_cells = (length + 111) / 112;
          for (int c = 0; c < sent_cells; c++) begin
            expected_q.push_back(make_cell(packet_bytes, c, c == sent_cells - 1, 1'b0, mcast, tc,
                                           dest, number));
          end
          expected_count[R_PACKETS]++;
          number = (number + 1) % 65536;
        end
        KIND_HEADER: expected_count[R_HEADER]++;
        KIND_SHORT: expected_count[R_SHORT]++;
        default: begin
          expected_count[(kind == KIND_LONG) ? R_LONG : R_FRAMING]++;
          sent_cells = (error_beat - 1) / 7;
          for (int c = 0; c < sent_cells; c++) begin
            expected_q.push_back(make_cell(packet_bytes, c, 1'b0, 1'b0, mcast, tc, dest, number));
          end
          if (sent_cells > 0) begin
            expected_q.push_back(make_cell(packet_bytes, sent_cells, 1'b1, 1'b1, mcast, tc, dest,
                                           number));
            expected_count[R_ABORT]++;
            number = (number + 1) % 65536;
          end
        end
      endcase
    end

    // Beats
    for (int b = 1; b <= beats; b++) begin
      if (cut >= 0 && b > cut) return;
      idle_cycles();
      for (int k = 0; k < 16; k++) begin
        s_tdata[8*k+:8] = (16 * (b - 1) + k < length) ? packet_bytes[16*(b-1)+k] : byte'($urandom);
      end
      if (b < beats) s_tkeep = '1;
      else s_tkeep = 16'((33'd1 << (length - 16 * (beats - 1))) - 1);
      if (b == bad_beat && b < beats) begin
        s_tkeep = 16'($urandom) & ~(16'd1 << $urandom_range(15, 0));
      end else if (b == bad_beat) begin
        bad_keep = (16'($urandom) | 16'h8000) & ~(16'd1 << $urandom_range(14, 1));
        s_tkeep = ($urandom_range(3, 0) == 0) ? 16'h0 : bad_keep;
      end
      s_tlast = b == beats;
      s_tdest = (wander && b > 1) ? 10'($urandom) : 10'(dest);
      s_tuser = (wander && b > 1) ? 4'($urandom) : {3'(tc), mcast};
      s_tvalid = 1'b1;
      // tready depends on state only, so its value at the falling edge holds at the next rise
      forever begin
        took = s_tready;
        @(negedge clk);
        if (took) break;
      end
      s_tvalid = 1'b0;
      s_tdest = 10'($urandom);
      s_tuser = 4'($urandom);
      s_tlast = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------- CELL CHECKER
  logic [CELL_BYTES*8-1:0] received;
  int received_beats;
  logic [CELL_BYTES*8-1:0] expected;

  always @(posedge clk) begin
    if (!started) begin
      received_beats = 0;
    end else if (!rst_n) begin
      received_beats = 0;
      if (s_tready) fail("tready high in reset");
    end else if (c_tvalid && c_tready) begin
      received[256*received_beats+:256] = c_tdata;
      if (c_tlast != (received_beats == 3)) fail($sformatf("tlast on cell beat %0d", received_beats));
      received_beats++;
      if (received_beats == 4) begin
        received_beats = 0;
        cells_seen++;
        if (expected_q.size() == 0) begin
          fail($sformatf("unexpected cell %h", received[127:0]));
        end else begin
          expected = expected_q.pop_front();
          if (received !== expected) begin
            fail($sformatf("cell %0d header %h expected %h", cells_seen, received[127:0],
                           expected[127:0]));
            for (int b = 16; b < CELL_BYTES; b++) begin
              if (received[8*b+:8] !== expected[8*b+:8]) begin
                fail($sformatf("  first payload byte differing: %0d", b));
                break;
              end
            end
          end
        end
      end
    end
  end

  // Each ready value is split into base, bypass and take in one of the ways that give it, so a
  // segmenter that drops a term takes a beat the checker does not, or the other way round.
  always @(negedge clk) begin
    bit ready;
    int split;
    ready = !hold_cells && $urandom_range(99, 0) < ready_percent;
    split = $urandom_range(3, 0);
    c_tready_base <= ready && split != 0;
    c_tready_bypass <= ready ? (split == 0 || 1'($urandom)) : split == 1;
    c_take <= ready ? (split == 0 || 1'($urandom)) : split == 2;
  end

  // Line-rate check: with every beat offered and every cell taken, tready never drops.
  int stall_cycles;
  always @(posedge clk) begin
    if (started && rst_n && s_tvalid && !s_tready) stall_cycles++;
  end

  // ---------------------------------------------------------------- REGISTERS
  task automatic reg_access(bit write, logic [15:0] address, output logic [31:0] data,
                            output bit error);
    @(negedge clk);
    reg_req.valid = 1'b1;
    reg_req.write = write;
    reg_req.addr = address;
    reg_req.wdata = 32'($urandom);
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.ready) fail("register answer not one cycle after valid");
    data = reg_rsp.rdata;
    error = reg_rsp.error;
  endtask

  task automatic check_counters(string when);
    logic [31:0] value;
    bit error;
    for (int c = 0; c < REGISTERS; c++) begin
      reg_access(1'b0, 16'(4 * c), value, error);
      if (error || value != 32'(expected_count[c])) begin
        fail($sformatf("%s counter 0x%0h read %0d error %0d, expected %0d", when, 4 * c, value,
                       error, expected_count[c]));
      end
    end
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  task automatic apply_reset();
    s_tvalid = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    started = 1'b1;
    repeat (2) @(negedge clk);
    expected_q.delete();
    foreach (expected_count[c]) expected_count[c] = 0;
    number = 0;
    rst_n = 1'b1;
    #0;
    if (s_tready) fail("tready high in the first cycle after reset");
    // A register read in the first cycle after reset
    reg_req.valid = 1'b1;
    reg_req.write = 1'b0;
    reg_req.addr = 16'h0;
    @(negedge clk);
    reg_req.valid = 1'b0;
    if (!reg_rsp.ready || reg_rsp.error || reg_rsp.rdata != 0) begin
      fail("register read in the first cycle after reset");
    end
  endtask

  // An IM restart under a full store: one packet whose two cells are held, and one whose first
  // cell is held and whose tlast is still to come. Both are cut in the first cycle of the IM
  // reset and counted in RESTART_DISCARDS, and the rest of the second is taken and discarded.
  task automatic restart_im(int serial);
    drain();
    hold_cells = 1'b1;
    unexpected_packet = 1'b1;
    forced_length = $urandom_range(224, 113);
    send_packet(KIND_GOOD, serial, -1);
    forced_length = $urandom_range(400, 200);
    fork
      send_packet(KIND_GOOD, serial + 1, -1);
    join_none
    repeat (200) @(negedge clk);
    if (s_tready) fail("tready high with every cell held");
    im_reset = 1'b1;
    expected_count[R_RESTART] += 2;
    number = (number + 2) % 65536;
    repeat ($urandom_range(8, 2)) @(negedge clk);
    wait fork;
    if (c_tvalid) fail("cell offered after the restart cut");
    im_reset = 1'b0;
    hold_cells = 1'b0;
    unexpected_packet = 1'b0;
    forced_length = 0;
  endtask

  task automatic drain();
    int wait_cycles = 0;
    while (expected_q.size() != 0 && wait_cycles < 100000) begin
      @(negedge clk);
      wait_cycles++;
    end
    repeat (20) @(negedge clk);
    if (expected_q.size() != 0) fail($sformatf("%0d cells never came", expected_q.size()));
  endtask

  initial begin
    automatic string build = "full";
    automatic int seed = 1;
    automatic int packets = 200;
    automatic int error_percent = 0;
    automatic int reset_run = 0;
    automatic int reset_at = -1;
    automatic int restart_run = 0;
    automatic int restart_at = -1;
    automatic logic [31:0] value;
    automatic bit error;
    kind_e kind;

    void'($value$plusargs("build=%s", build));
    if (build == BUILD) begin
      void'($value$plusargs("seed=%d", seed));
      void'($value$plusargs("packets=%d", packets));
      void'($value$plusargs("errors=%d", error_percent));
      void'($value$plusargs("reset=%d", reset_run));
      void'($value$plusargs("restart=%d", restart_run));
      busy_percent = 70;
      void'($value$plusargs("busy=%d", busy_percent));
      sizes = "random";
      void'($value$plusargs("sizes=%s", sizes));
      wander = $test$plusargs("wander");
      process::self().srandom(seed);
      ready_percent = (busy_percent == 100) ? 100 : 60;
      $display("%s build, seed %0d, packets %0d, errors %0d%%", BUILD, seed, packets, error_percent);

      active = 1'b1;
      @(negedge clk);
      apply_reset();
      if (reset_run != 0) reset_at = $urandom_range(packets - 1, packets / 4);
      if (restart_run != 0) restart_at = $urandom_range(packets - 1, packets / 4);

      for (int p = 0; p < packets; p++) begin
        kind = KIND_GOOD;
        if ($urandom_range(99, 0) < error_percent) kind = kind_e'($urandom_range(4, 1));
        if (p == reset_at) begin
          send_packet(KIND_GOOD, p, $urandom_range(20, 1));
          apply_reset();
          continue;
        end
        if (p == restart_at) begin
          restart_im(p);
          check_counters("after restart");
        end
        send_packet(kind, p, -1);
      end
      drain();
      check_counters("end");

      // Clear by write, and an offset past the counters
      reg_access(1'b1, 16'h0000, value, error);
      expected_count[R_PACKETS] = 0;
      check_counters("after clear");
      reg_access(1'b0, 16'h001C, value, error);
      if (!error) fail("offset 0x1C answered without error");
      if (restart_run != 0 && expected_count[R_RESTART] == 0) fail("no packet was cut");

      $display("%s: %0d cells checked, %0d cycles with tready low", BUILD, cells_seen,
               stall_cycles);
      if (busy_percent == 100 && stall_cycles != 0) fail("tready dropped at line rate");
      if (cells_seen == 0) fail("no cell was checked");
      if (errors == 0) $display("TEST PASSED");
      else $display("TEST FAILED: %0d errors", errors);
      $finish;
    end
  end

endmodule
