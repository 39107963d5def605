// List stage of reassembly: link RAM, send and release lists, walkers and context state.
module rsf_pkt_reasm_lists
  import rsf_pkg::*;
  import rsf_pkt_reasm_pkg::*;
#(
    parameter  rsf_cfg_t    CFG    = RSF_CFG_FULL,
    parameter  type         list_t = logic,
    localparam int unsigned ADDR_W = $clog2(CFG.ob_cells)
) (
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  logic    [                1:0] phase_i,
    // decision of the descriptor stage
    input  logic    [CONTEXT_INDEX_W-1:0] desc_context_i,
    input  logic    [         ADDR_W-1:0] desc_addr_i,
    input  logic                          step_i,
    input  logic                          step_valid_i,
    input  logic                          step_link_i,
    input  logic                          step_release_old_i,
    input  target_e                       step_target_i,
    input  list_t                         step_chain_i,
    input  list_t                         step_old_i,
    input  logic                          step_class_i,
    input  logic                          step_partial_add_i,
    input  logic                          step_partial_remove_i,
    input  logic    [ PACKET_COUNT_W-1:0] step_partial_count_i,
    input  logic                          step_sequence_i,
    // timeout sweep
    input  logic    [CONTEXT_INDEX_W-1:0] sweep_index_i,
    input  logic                          sweep_expire_i,
    input  logic                          sweep_release_i,
    input  list_t                         sweep_chain_i,
    input  logic    [ PACKET_COUNT_W-1:0] sweep_count_i,
    // reads and releases by address
    output logic                          read_valid_o,
    input  logic                          read_ready_i,
    output logic    [    CELL_ADDR_W-1:0] read_addr_o,
    output logic                          release_valid_o,
    input  logic                          release_ready_i,
    output logic    [    CELL_ADDR_W-1:0] release_addr_o,
    // send stage
    input  logic                          request_room_i,
    output logic                          walk_pop_o,
    output logic                          walk_first_o,
    output logic                          walk_end_o,
    // context state
    output logic    [       CONTEXTS-1:0] context_valid_o,
    output logic    [       CONTEXTS-1:0] sequence_valid_o,
    output logic    [      PARTIAL_W-1:0] partial_o
);

  localparam int unsigned LIST_COUNT_W = ADDR_W + 1;

  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic              packet_end;  // set on the last cell of a packet in a send list
  } link_t;

  // STATE
  logic [CONTEXTS-1:0] context_valid_q;
  logic [CONTEXTS-1:0] sequence_valid_q;
  logic [PARTIAL_W-1:0] partial_q;
  list_t list_q[LISTS];

  // LINK RAM
  logic link_re;
  logic [ADDR_W-1:0] link_raddr;
  link_t link_rdata;
  logic link_we;
  logic [ADDR_W-1:0] link_waddr;
  link_t link_wdata;

  rsf_ram_1r1w #(
      .WIDTH($bits(link_t)),
      .DEPTH(CFG.ob_cells)
  ) u_links (
      .clk_i  (clk_i),
      .we_i   (link_we),
      .waddr_i(link_waddr),
      .wdata_i(link_wdata),
      .re_i   (link_re),
      .raddr_i(link_raddr),
      .rdata_o(link_rdata)
  );

  // LINK READS
  logic walk_read_phase;
  logic release_read_phase;
  logic [ADDR_W-1:0] walk_head;
  logic walk_class;
  logic walk_class_q;
  logic walk_active_q;

  assign release_read_phase = phase_i == 2'd0;
  assign walk_read_phase = phase_i == 2'd1;
  assign walk_class = walk_active_q ? walk_class_q : (list_q[LIST_SEND0].count == '0);
  assign walk_head = list_q[32'(walk_class)].head;

  always_comb begin
    link_re = release_read_phase || walk_read_phase;
    link_raddr = release_read_phase ? list_q[LIST_RELEASE].head : walk_head;
  end

  // LINK WRITES
  // Link writes: the sweep's release in phase 1, the first write in phase 2, the second in 3.
  // An append onto an empty list sets its head instead of writing a link.
  int unsigned append_list;
  logic append;
  list_t append_chain;
  logic release_pop;
  logic [LIST_COUNT_W-1:0] append_base;

  always_comb begin
    append = 1'b0;
    append_list = LIST_RELEASE;
    append_chain = step_chain_i;
    link_we = 1'b0;
    link_waddr = step_old_i.tail;
    link_wdata = '{addr: desc_addr_i, packet_end: 1'b0};

    if (phase_i == 2'd1 && sweep_release_i) begin
      append = 1'b1;
      append_chain = sweep_chain_i;
    end else if (phase_i == 2'd2 && step_i && step_link_i) begin
      link_we = 1'b1;
    end else if (phase_i == 2'd2 && step_i && step_release_old_i) begin
      append = 1'b1;
      append_chain = step_old_i;
    end else if (phase_i == 2'd3 && step_i && step_target_i != TARGET_NONE) begin
      append = 1'b1;
      append_list = (step_target_i == TARGET_SEND) ? 32'(step_class_i) : LIST_RELEASE;
    end

    append_base = list_q[append_list].count - LIST_COUNT_W'(release_pop && append_list == LIST_RELEASE);
    if (append && append_base != '0) begin
      link_we = 1'b1;
      link_waddr = list_q[append_list].tail;
      link_wdata = '{addr: append_chain.head, packet_end: 1'b1};
    end
  end

  // ---------------------------------------------------------------- WALKERS
  logic read_valid_q;
  logic [ADDR_W-1:0] read_addr_q;
  logic release_valid_q;
  logic [ADDR_W-1:0] release_addr_q;
  logic walk_pop;
  logic walk_end;
  logic request_room;

  assign request_room = request_room_i;

  assign release_pop = (phase_i == 2'd1) && (list_q[LIST_RELEASE].count != '0)
      && (!release_valid_q || release_ready_i);
  assign walk_pop = (phase_i == 2'd2) && (list_q[32'(walk_class_q)].count != '0)
      && (!read_valid_q || read_ready_i) && request_room;
  assign walk_end = (list_q[32'(walk_class_q)].count == LIST_COUNT_W'(1)) || link_rdata.packet_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_addr_q <= '0;
      release_valid_q <= 1'b0;
      release_addr_q <= '0;
      walk_class_q <= 1'b0;
      walk_active_q <= 1'b0;
      for (int l = 0; l < LISTS; l++) begin
        list_q[l] <= '0;
      end
      context_valid_q <= '0;
      sequence_valid_q <= '0;
      partial_q <= '0;
    end else begin
      if (read_ready_i) begin
        read_valid_q <= 1'b0;
      end
      if (release_ready_i) begin
        release_valid_q <= 1'b0;
      end
      if (walk_read_phase) begin
        walk_class_q <= walk_class;
      end

      if (release_pop) begin
        release_valid_q <= 1'b1;
        release_addr_q <= list_q[LIST_RELEASE].head;
        list_q[LIST_RELEASE].count <= list_q[LIST_RELEASE].count - 1'b1;
        list_q[LIST_RELEASE].head <= link_rdata.addr;
      end

      if (walk_pop) begin
        read_valid_q <= 1'b1;
        read_addr_q <= list_q[32'(walk_class_q)].head;
        list_q[32'(walk_class_q)].count <= list_q[32'(walk_class_q)].count - 1'b1;
        list_q[32'(walk_class_q)].head <= link_rdata.addr;
        walk_active_q <= !walk_end;
      end

      if (append) begin
        if (append_base == '0) begin
          list_q[append_list].head <= append_chain.head;
        end
        list_q[append_list].tail  <= append_chain.tail;
        list_q[append_list].count <= append_base + append_chain.count;
      end

      // Contexts and the partial count
      if (phase_i == 2'd2 && step_i) begin
        context_valid_q[desc_context_i] <= step_valid_i;
        if (step_sequence_i) begin
          sequence_valid_q[desc_context_i] <= 1'b1;
        end
        partial_q <= partial_q + PARTIAL_W'(step_partial_add_i)
            - (step_partial_remove_i ? PARTIAL_W'(step_partial_count_i) : '0);
      end
      if (phase_i == 2'd1 && sweep_expire_i) begin
        context_valid_q[sweep_index_i] <= sweep_release_i;
        if (sweep_release_i) begin
          partial_q <= partial_q - PARTIAL_W'(sweep_count_i);
        end
      end
    end
  end

  assign read_valid_o = read_valid_q;
  assign read_addr_o = CELL_ADDR_W'(read_addr_q);
  assign release_valid_o = release_valid_q;
  assign release_addr_o = CELL_ADDR_W'(release_addr_q);

  assign walk_pop_o = walk_pop;
  assign walk_first_o = !walk_active_q;
  assign walk_end_o = walk_end;
  assign context_valid_o = context_valid_q;
  assign sequence_valid_o = sequence_valid_q;
  assign partial_o = partial_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_read_held :
  assert property (read_valid_o && !read_ready_i |=> read_valid_o && $stable(read_addr_o));
  a_release_held :
  assert property (release_valid_o && !release_ready_i |=> release_valid_o && $stable(
      release_addr_o
  ));
  a_partial_no_underflow :
  assert property (step_i && phase_i == 2'd2 && step_partial_remove_i |->
      partial_q >= PARTIAL_W'(step_partial_count_i));
  a_list_within_buffer :
  assert property (32'(list_q[LIST_RELEASE].count) <= CFG.ob_cells);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
