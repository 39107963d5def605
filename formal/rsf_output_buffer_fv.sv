// Proof harness for one output buffer with links, banks and transmit FIFOs cut.
module rsf_output_buffer_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS    = 2,
    parameter  bit          PACKET   = 1'b0,
    parameter  bit          CONTRACT = 1'b0,              // blocks cut to their contracts
    localparam int unsigned LINKS    = 4,
    localparam int unsigned ADDR_W   = $clog2(8 * PORTS)
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input rsf_ctrl_t                   ctrl_i,
    input rsf_link_beat_t              link_i         [LINKS],
    input logic                        beat_ready_i   [PORTS],
    input logic                        desc_ready_i   [PORTS],
    input logic                        read_valid_i   [PORTS],
    input logic           [ADDR_W-1:0] read_addr_i    [PORTS],
    input logic                        release_valid_i[PORTS],
    input logic           [ADDR_W-1:0] release_addr_i [PORTS],
    input rsf_reg_req_t                reg_req_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: LINKS - 4,
      ib_cells: 64,
      ob_cells: 8 * PORTS
  };
  localparam int unsigned K = CFG.modules;

  // ---------------------------------------------------------------- RESET
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  // ---------------------------------------------------------------- LINK VERDICTS
  // A good cell obeys the tag rule of the verdict: unicast to one local port, multicast to a
  // nonempty set of local ports and only on a direct link.
  for (genvar l = 0; l < LINKS; l++) begin : g_link
    rsf_tag_t tag;

    assign tag = link_i[l].side;

    always_comb begin
      if (link_i[l].kind[0]) begin
        assume (tag.dest_ports[PORTS-1:0] != '0);
        assume ((tag.dest_ports >> PORTS) == '0);
        assume (tag.mcast || $countones(tag.dest_ports) == 1);
        assume (!tag.mcast || l < K);
      end
    end
  end

  // ---------------------------------------------------------------- UNIT
  logic [1:0] phase;
  logic [SLOT_W-1:0] unused_slot;

  rsf_slot_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .phase_o(phase),
      .slot_o (unused_slot)
  );

  logic [NUM_CLASSES-1:0] xoff;
  logic beat_valid[PORTS];
  logic [BEAT_W-1:0] beat_data[PORTS];
  logic [SIDE_W-1:0] beat_side[PORTS];
  logic beat_last[PORTS];
  rsf_reg_rsp_t reg_rsp;
  logic [MAX_LINKS+3:0] err;
  logic drained;

  logic desc_valid[PORTS];
  rsf_pkt_desc_t desc[PORTS];
  logic read_ready[PORTS];
  logic release_ready[PORTS];

  rsf_output_buffer #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .om_index_i     (MOD_W'(1)),
      .ram_inject_i   ('0),
      .phase_i        (phase),
      .ctrl_i         (ctrl_i),
      .link_i         (link_i),
      .xoff_o         (xoff),
      .beat_valid_o   (beat_valid),
      .beat_ready_i   (beat_ready_i),
      .beat_data_o    (beat_data),
      .beat_side_o    (beat_side),
      .beat_last_o    (beat_last),
      .desc_valid_o   (desc_valid),
      .desc_ready_i   (desc_ready_i),
      .desc_o         (desc),
      .read_valid_i   (read_valid_i),
      .read_ready_o   (read_ready),
      .read_addr_i    (read_addr_i),
      .release_valid_i(release_valid_i),
      .release_ready_o(release_ready),
      .release_addr_i (release_addr_i),
      .reg_req_i      (reg_req_i),
      .reg_rsp_o      (reg_rsp),
      .err_o          (err),
      .drained_o      (drained)
  );

  // ---------------------------------------------------------------- NO INJECTION
  // Injection is tied off, so no request is pending, nothing is stored with a flip and no
  // pointer fails parity. The buffer must never freeze, or the accounting checks would stop.
  logic [2*PORTS-1:0] queue_tainted;
  logic buffer_tainted;

  for (genvar p = 0; p < PORTS; p++) begin : g_taint
    for (genvar c = 0; c < 2; c++) begin : g_class
      if (CONTRACT) begin : g_contract
        assign queue_tainted[2*p+c] =
            u_dut.g_port_queues[p].g_class[c].u_queue.u_queue_contract.tainted_q;
      end else begin : g_checker
        assign queue_tainted[2*p+c] =
            u_dut.g_port_queues[p].g_class[c].u_queue.u_queue_sva.tainted_q;
      end
    end
  end

  a_no_injection :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !u_dut.u_inject.u_pending.pointer_q && !buffer_tainted && queue_tainted == '0);

  a_never_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.frozen_q);

  // Only the build without contracts binds the buffer checker. The contract build takes its
  // reassembly requests from the descriptor contract and runs no cover.
  if (CONTRACT) begin : g_contract
    assign buffer_tainted = 1'b0;

    // ---------------------------------------------------------------- TAGS OF GOOD CELLS
    // A good verdict and its tag travel apart, the tag in its beat-0 row and then in the tag
    // register, so the tag rule is restated on both for the induction step.
    for (genvar l = 0; l < LINKS; l++) begin : g_link_tag
      rsf_tag_t window_tag;
      rsf_tag_t tag;

      assign window_tag = u_dut.u_input.g_link[l].window_tag;
      assign tag = u_dut.u_input.g_link[l].tag_q;

      a_drawn_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_dut.u_input.g_link[l].u_link.drawn_q[2] || window_tag.dest_ports[PORTS-1:0] != '0);

      a_verdict_tag :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !u_dut.u_input.g_link[l].u_link.verdict_q[2] || tag.dest_ports[PORTS-1:0] != '0);

      a_tag_copies :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          32'(u_dut.u_input.g_link[l].copies_q) == $countones(tag.dest_ports[PORTS-1:0]));
    end
  end else begin : g_checker
    assign buffer_tainted = u_dut.u_output_buffer_sva.tainted_q;

    // ---------------------------------------------------------------- READS AND RELEASES
    // Reassembly reads or releases only a copy it was given with a descriptor and still holds,
    // never both at once, and holds valid and address until the grant. In the cell build the
    // requests are ignored.
    localparam int unsigned ROWS_PER_GROUP = CFG.ob_cells / PORTS;
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS_PER_GROUP);

    for (genvar p = 0; p < PORTS; p++) begin : g_requester
      logic read_waiting_q;
      logic release_waiting_q;
      logic [ADDR_W-1:0] read_addr_q;
      logic [ADDR_W-1:0] release_addr_q;

      always_ff @(posedge clk_i) begin
        read_waiting_q    <= rst_ni && read_valid_i[p] && !read_ready[p];
        release_waiting_q <= rst_ni && release_valid_i[p] && !release_ready[p];
        read_addr_q       <= read_addr_i[p];
        release_addr_q    <= release_addr_i[p];
      end

      always_comb begin
        if (rst_ni && PACKET) begin
          assume (!read_valid_i[p] || u_dut.u_output_buffer_sva.given_q
              [read_addr_i[p][ADDR_W-1:ROW_ADDR_W]][read_addr_i[p][ROW_ADDR_W-1:0]][p]);
          assume (!release_valid_i[p] || u_dut.u_output_buffer_sva.given_q
              [release_addr_i[p][ADDR_W-1:ROW_ADDR_W]][release_addr_i[p][ROW_ADDR_W-1:0]][p]);
          assume (!(read_valid_i[p] && release_valid_i[p] && read_addr_i[p] == release_addr_i[p]));
          assume (!read_waiting_q || read_valid_i[p] && read_addr_i[p] == read_addr_q);
          assume (!release_waiting_q || release_valid_i[p] && release_addr_i[p] == release_addr_q);
        end
      end
    end

    // ---------------------------------------------------------------- COVER
    // A multicast cell takes one row for copies in both port queues, a group takes writes in two
    // phases of one window, and a row is read, freed and written again.
    localparam int unsigned ROWS = CFG.ob_cells / PORTS;

    logic [PORTS-1:0] written_q;
    logic [PORTS-1:0][ROWS-1:0] returned_q;
    logic [PORTS-1:0] reused;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q  <= '0;
        returned_q <= '0;
      end else begin
        written_q <= written_q | u_dut.write_start;
        for (int g = 0; g < PORTS; g++) begin
          if (u_dut.row_free[g]) returned_q[g][u_dut.freed_row[g]] <= 1'b1;
        end
      end
    end

    for (genvar g = 0; g < PORTS; g++) begin : g_reuse
      assign reused[g] = u_dut.row_pop[g] && returned_q[g][u_dut.row_head[g]];
    end

    c_multicast_written :
    cover property (@(posedge clk_i) disable iff (!rst_ni)
        u_dut.write_start[0] && u_dut.write_mcast[0] && u_dut.write_copies[0] == 4'd2);

    c_group_written_twice :
    cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.write_start[1] && written_q[1]);

    c_row_freed :
    cover property (@(posedge clk_i) disable iff (!rst_ni) u_dut.row_free != '0);

    c_row_reused :
    cover property (@(posedge clk_i) disable iff (!rst_ni) reused != '0);
  end

endmodule
