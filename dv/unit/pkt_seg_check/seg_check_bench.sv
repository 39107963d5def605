// Segmenter against the packet reference model: every cell, every counter.
// verilator lint_off BLKSEQ
module seg_check_bench
  import rsf_pkg::*;
  import rsf_pkt_tb_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter int PORT = 13,
    parameter string BUILD = "full"
);

  localparam int P = CFG.modules * CFG.ports_per_module;
  localparam int MAX_BYTES = pkt_max_bytes(CFG);

  // ---------------------------------------------------------------- CLOCK AND DUT
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic im_reset = 1'b0;  // no IM behind the port, so no restart
  longint cycle = 0;
  bit active = 1'b0;

  always #1 clk = !clk;
  always_ff @(posedge clk) cycle <= cycle + 1;

  logic [PKT_BEAT_W-1:0] s_tdata;
  logic [PKT_KEEP_W-1:0] s_tkeep;
  logic s_tvalid = 1'b0;
  logic s_tlast;
  logic [GROUP_W-1:0] s_tdest;
  logic [PKT_TUSER_IN_W-1:0] s_tuser;
  logic s_tready;
  logic [BEAT_W-1:0] cell_tdata;
  logic cell_tvalid;
  logic cell_tlast;
  logic cell_tready;  // as the segmenter rebuilds it from the three below
  logic cell_tready_base = 1'b0;
  logic cell_tready_bypass = 1'b0;
  logic cell_take = 1'b0;
  rsf_reg_req_t reg_req = '0;
  rsf_reg_rsp_t reg_rsp;

  rsf_pkt_segmenter #(
      .CFG(CFG)
  ) u_segmenter (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .s_axis_tdata_i      (s_tdata),
      .s_axis_tkeep_i      (s_tkeep),
      .s_axis_tvalid_i     (s_tvalid),
      .s_axis_tlast_i      (s_tlast),
      .s_axis_tdest_i      (s_tdest),
      .s_axis_tuser_i      (s_tuser),
      .s_axis_tready_o     (s_tready),
      .cell_tdata_o        (cell_tdata),
      .cell_tvalid_o       (cell_tvalid),
      .cell_tlast_o        (cell_tlast),
      .cell_tready_base_i  (cell_tready_base),
      .cell_tready_bypass_i(cell_tready_bypass),
      .cell_take_i         (cell_take),
      .im_reset_i          (im_reset),
      .reg_req_i           (reg_req),
      .reg_rsp_o           (reg_rsp)
  );

`include "pkt_check_common.svh"

  assign cell_tready = cell_tready_base || (cell_tready_bypass && cell_take);

  // ---------------------------------------------------------------- LINE CARD
  // The unit sees the synchronized reset, so it may take a beat at the first edge after
  // rst_ni rises.
  int idle_percent = 0;
  int ready_percent = 100;
  bit sending = 1'b0;
  bit in_reset = 1'b1;
  bit present_in_reset = 1'b0;
  bit rate_check = 1'b0;
  longint released = 0;
  int expected_ids[$];  // frames that send cells, in order
  longint frames_done = 0;
  int frame_beat = 0;
  longint cells_made = 0;
  longint cells_left = 0;

  always @(posedge clk) begin
    if (active) begin
      bit [PKT_BEAT_W-1:0] data;
      int keep;
      bit last;
      int dest;
      int tc;
      bit mcast;
      int verdict;

      if (!rst_n && s_tready) fail("tready high in reset");
      if (rate_check && cycle > released + 4 && s_tvalid && !s_tready) fail("tready low at line rate");

      if (s_tvalid && s_tready && !in_reset) begin
        frame_beat++;
        cells_made += pkt_seg_cells_by_beat(pkt_source_frame(PORT), frame_beat) -
            pkt_seg_cells_by_beat(pkt_source_frame(PORT), frame_beat - 1);
        verdict = pkt_source_taken(PORT, cycle);
        if (verdict != -1) begin
          sending = 1'b0;
          frames_done++;
          frame_beat = 0;
        end
      end

      if (!sending && (!in_reset || present_in_reset) && pkt_line_backlog(PORT) > 0 &&
          pkt_random(100) >= idle_percent &&
          pkt_source_beat(PORT, data, keep, last, dest, tc, mcast) != 0) begin
        sending = 1'b1;
        if (pkt_seg_cells(pkt_source_frame(PORT)) > 0) expected_ids.push_back(pkt_source_frame(PORT));
      end

      // A beat once shown stays until taken, so idle cycles fall only between packets
      if (sending && pkt_source_beat(PORT, data, keep, last, dest, tc, mcast) != 0) begin
        s_tvalid <= 1'b1;
        s_tdata  <= data;
        s_tkeep  <= PKT_KEEP_W'(keep);
        s_tlast  <= last;
        // tdest and tuser count on the first beat only, so later beats carry noise
        if (frame_beat == 0) begin
          s_tdest <= GROUP_W'(dest);
          s_tuser <= {3'(tc), mcast};
        end else begin
          s_tdest <= GROUP_W'($urandom());
          s_tuser <= PKT_TUSER_IN_W'($urandom());
        end
      end else begin
        s_tvalid <= 1'b0;
        s_tdata  <= {4{$urandom()}};
        s_tkeep  <= PKT_KEEP_W'($urandom());
        s_tlast  <= 1'($urandom());
        s_tdest  <= GROUP_W'($urandom());
        s_tuser  <= PKT_TUSER_IN_W'($urandom());
      end
    end
  end

  // ---------------------------------------------------------------- CELL CHECK
  logic [3:0][BEAT_W-1:0] cell_beats;
  int cell_beat = 0;
  int cell_index = 0;
  longint cells_seen = 0;
  longint aborts_seen = 0;
  logic [BEAT_W-1:0] held_data;
  logic held_last;
  bit held = 1'b0;

  task automatic check_cell();
    bit [1023:0] want;
    logic [1023:0] seen = cell_beats;
    int id;
    bit aborted;
    if (expected_ids.size() == 0) begin
      fail("cell with no packet expected");
      return;
    end
    id = expected_ids[0];
    pkt_seg_cell(id, cell_index, want);
    aborted = want[64];

    if (aborted) aborts_seen++;
    if (seen[127:0] != want[127:0]) begin
      fail($sformatf("packet %0d cell %0d header %h, expected %h", id, cell_index, seen[127:0],
                     want[127:0]));
      if (errors == 1) for (int f = id - 4; f <= id + 1; f++) if (f >= 0) pkt_frame_show(f);
    end
    else if (seen[1023:128] != want[1023:128])
      fail($sformatf("packet %0d cell %0d payload differs", id, cell_index));
    cells_seen++;
    cell_index++;
    if (cell_index == pkt_seg_cells(id)) begin
      void'(expected_ids.pop_front());
      cell_index = 0;
    end
  endtask

  always @(posedge clk) begin
    if (active) begin
      bit ready;
      int split;

      if (!rst_n && cell_tvalid) fail("cell_tvalid high in reset");

      // Cells held full: made from the beats taken, less those whose last beat has left. A
      // beat is taken at this edge only with tready high, so the count is the one before it.
      if (rst_n && cycle > released + 4 && !s_tready && cells_made - cells_left < 3)
        fail($sformatf("tready low with %0d of three cells full", cells_made - cells_left));
      if (!in_reset && held && (!cell_tvalid || cell_tdata != held_data || cell_tlast != held_last))
        fail("cell beat changed before it was taken");
      held = cell_tvalid && !cell_tready && !in_reset;
      held_data = cell_tdata;
      held_last = cell_tlast;

      if (cell_tvalid && cell_tready && !in_reset) begin
        cell_beats[cell_beat] = cell_tdata;
        if (cell_tlast != (cell_beat == 3)) fail($sformatf("cell_tlast on beat %0d", cell_beat));
        cell_beat = (cell_beat + 1) % 4;
        if (cell_beat == 0) begin
          cells_left++;
          check_cell();
        end
      end
      // Ready drawn as before, then split into the ingress port's parts in one of the ways
      // that give it
      ready = ready_percent >= 100 || pkt_random(100) < ready_percent;
      split = $urandom_range(3, 0);
      cell_tready_base <= ready && split != 0;
      cell_tready_bypass <= ready ? (split == 0 || 1'($urandom())) : split == 1;
      cell_take <= ready ? (split == 0 || 1'($urandom())) : split == 2;
    end
  end

  // ---------------------------------------------------------------- REGISTERS
  // Every counter against the model, then cleared by a write. The unit is idle by then, so
  // the counter must read zero after it.
  task automatic check_counters();
    logic [31:0] value;
    bit error;
    for (int c = 0; c < SEG_COUNTERS; c++) begin
      access(1'b0, 4 * c, 32'h0, value, error);
      if (error) fail($sformatf("%s answered error", seg_counter_e'(c)));
      if (longint'(value) != pkt_port_count(PORT, c))
        fail($sformatf("%s reads %0d, expected %0d", seg_counter_e'(c), value, pkt_port_count(PORT, c)));
      access(1'b1, 4 * c, $urandom(), value, error);
      access(1'b0, 4 * c, 32'h0, value, error);
      if (error || value != 0) fail($sformatf("%s reads %0d after a write", seg_counter_e'(c), value));
    end
    $display("  %s: packets %0d, drops header %0d framing %0d short %0d long %0d, abort cells %0d",
             BUILD, pkt_port_count(PORT, SEG_PACKETS), pkt_port_count(PORT, SEG_HEADER_DROPS),
             pkt_port_count(PORT, SEG_FRAMING_DROPS), pkt_port_count(PORT, SEG_SHORT_DROPS),
             pkt_port_count(PORT, SEG_LONG_DROPS), pkt_port_count(PORT, SEG_ABORT_CELLS));
    // RESTART_DISCARDS follows the model's counters. No IM restarts here, so it reads zero.
    access(1'b0, 4 * SEG_COUNTERS, 32'h0, value, error);
    if (error || value != 0) fail($sformatf("RESTART_DISCARDS reads %0d error %0d", value, error));
    for (int offset = 4 * SEG_COUNTERS + 4; offset < 256; offset += 4) begin
      access(1'b0, offset, 32'h0, value, error);
      if (!error) fail($sformatf("unmapped offset %0h did not answer error", offset));
    end
  endtask

  // ---------------------------------------------------------------- STIMULUS
  int mcast_percent = 10;

  task automatic queue_packets(int count, int error_percent, string sizes);
    int small_sizes[6] = '{64, 65, 111, 112, 113, 128};
    int limit_sizes[8] = '{64, 111, 112, 113, 224, 225, MAX_BYTES - 1, MAX_BYTES};
    for (int i = 0; i < count; i++) begin
      int tc = pkt_random(8);
      int length = 0;
      int fault = FAULT_NONE;
      if (sizes == "small") length = small_sizes[pkt_random(6)];
      if (sizes == "limits") length = limit_sizes[i%8];
      if (pkt_random(100) < error_percent) fault = 1 + pkt_random(FAULT_KEEP);
      if (fault == FAULT_NONE && pkt_random(100) < mcast_percent)
        void'(pkt_send_mcast(PORT, pkt_random(MCAST_GROUPS), tc, length));
      else void'(pkt_send(PORT, pkt_random(P), tc, length, fault));
    end
    void'(pkt_send(PORT, 0, 0, 64, FAULT_NONE));
    if (sizes == "limits") begin
      void'(pkt_send(PORT, 0, 0, 0, FAULT_LONG));
      void'(pkt_send(PORT, 1, 1, 0, FAULT_SHORT));
      void'(pkt_send(PORT, 2, 2, MAX_BYTES, FAULT_NO_LAST));
      void'(pkt_send(PORT, 3, 3, 64, FAULT_NONE));
      void'(pkt_send(PORT, 4, 4, 64, FAULT_KEEP));
      void'(pkt_send(PORT, 5, 5, MAX_BYTES, FAULT_KEEP));
      void'(pkt_send(PORT, 6, 6, 64, FAULT_NONE));
    end
  endtask

  task automatic wait_drained(int limit);
    int waited = 0;
    while ((pkt_line_backlog(PORT) > 0 || expected_ids.size() > 0) && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    repeat (20) @(posedge clk);
    if (pkt_line_backlog(PORT) > 0) fail($sformatf("%0d frames never taken", pkt_line_backlog(PORT)));
    if (expected_ids.size() > 0) fail($sformatf("%0d packets still owe cells", expected_ids.size()));
  endtask

  task automatic reset_for(int cycles);
    in_reset = 1'b1;
    #0.3 rst_n = 1'b0;
    sending = 1'b0;
    cell_beat = 0;
    cell_index = 0;
    frame_beat = 0;
    cells_made = 0;
    cells_left = 0;
    pkt_restart();
    expected_ids.delete();
    repeat (cycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
    released = cycle;
  endtask

  // ---------------------------------------------------------------- MAIN
  initial begin
    automatic string sizes = "random";
    automatic int packets;
    automatic int error_percent = 0;
    automatic int reset_run = 0;
    automatic int class_map = 0;
    if (build_chosen()) begin
      void'($value$plusargs("errors=%d", error_percent));
      void'($value$plusargs("sizes=%s", sizes));
      void'($value$plusargs("idle=%d", idle_percent));
      void'($value$plusargs("ready=%d", ready_percent));
      void'($value$plusargs("reset=%d", reset_run));
      void'($value$plusargs("class_map=%h", class_map));
      void'($value$plusargs("mcast=%d", mcast_percent));
      start_run(packets);
      pkt_set_class_map(class_map);
      pkt_set_traffic(0, 0, 0.0, 8'hff, 64, MAX_BYTES);

      // A packet waits with tvalid high through the reset
      void'(pkt_send(PORT, 5, 1, 200, FAULT_NONE));
      present_in_reset = 1'b1;
      reset_for(6);
      present_in_reset = 1'b0;

      queue_packets(packets / 2, error_percent, sizes);
      rate_check = sizes == "small" && error_percent == 0 && idle_percent == 0 && ready_percent >= 100;
      if (reset_run != 0) begin
        repeat (200 + pkt_random(400)) @(posedge clk);
        if (!sending) fail("reset run found no packet on the wire");
        reset_for(5);
        queue_packets(packets / 2, error_percent, sizes);
      end else begin
        queue_packets(packets - packets / 2, error_percent, sizes);
      end
      wait_drained(2000 * packets);
      rate_check = 1'b0;
      check_counters();
      if (pkt_errors() != 0) fail($sformatf("%0d model errors", pkt_errors()));
      if (cells_seen == 0) fail("no cell seen");
      $display("  %s: %0d frames, %0d cells, %0d abort cells", BUILD, frames_done, cells_seen, aborts_seen);
      finish_run();
    end else begin
      // The bench of the other build stays in reset.
      #0.1 rst_n = 1'b0;
    end
  end

endmodule
