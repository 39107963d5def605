// Proof harness for one output buffer with links, banks and transmit FIFOs cut.
module rsf_output_buffer_fv
  import rsf_pkg::*;
#(
    parameter  int unsigned PORTS = 2,
    localparam int unsigned LINKS = 4
) (
    input logic           clk_i,
    input logic           rst_ni,
    input rsf_ctrl_t      ctrl_i,
    input rsf_link_beat_t link_i      [LINKS],
    input logic           beat_ready_i[PORTS],
    input rsf_reg_req_t   reg_req_i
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

  rsf_output_buffer #(
      .CFG(CFG)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .om_index_i  (MOD_W'(1)),
      .ram_inject_i('0),
      .phase_i     (phase),
      .ctrl_i      (ctrl_i),
      .link_i      (link_i),
      .xoff_o      (xoff),
      .beat_valid_o(beat_valid),
      .beat_ready_i(beat_ready_i),
      .beat_data_o (beat_data),
      .beat_side_o (beat_side),
      .beat_last_o (beat_last),
      .reg_req_i   (reg_req_i),
      .reg_rsp_o   (reg_rsp),
      .err_o       (err)
  );

  // Without injection no pointer fails parity, so the accounting checks never switch off.
  a_never_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !u_dut.frozen_q);

  // ---------------------------------------------------------------- COVER
  // The depth is useful only if a row is freed and written again, and a shared row is read
  // by two ports before it is freed.
  localparam int unsigned ROWS = CFG.ob_cells / PORTS;

  logic [ROWS-1:0] returned_q;
  logic shared_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      returned_q    <= '0;
      shared_read_q <= 1'b0;
    end else begin
      if (u_dut.row_free[0]) returned_q[u_dut.freed_row[0]] <= 1'b1;
      if (u_dut.read_start[0] && !u_dut.row_free[0]) shared_read_q <= 1'b1;
    end
  end

  c_row_reused :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      u_dut.row_pop[0] && returned_q[u_dut.row_head[0]]);

  c_shared_row_freed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) shared_read_q && u_dut.row_free[0]);

endmodule
