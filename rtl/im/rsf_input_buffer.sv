// Input buffer of one input module: cell storage, queues, occupancy and the read plan.
module rsf_input_buffer
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  bit          PACKET    = 1'b0,
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned N         = CFG.ports_per_module
) (
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    input  logic              [      MOD_W-1:0]                                 im_index_i,
    input  logic              [            1:0]                                 phase_i,
    input  rsf_mask_t                                                           mask_i,
    input  rsf_ram_inject_t                                                     ram_inject_i,
    // ingress ports
    input  logic              [          N-1:0]                                 cell_valid_i,
    output logic              [          N-1:0]                                 cell_ready_o,
    input  rsf_ib_cell_t      [          N-1:0]                                 cell_i,
    input  logic              [          N-1:0]                                 admit_i,
    output rsf_ib_occupancy_t                                                   occupancy_o,
    input  logic              [          N-1:0]                                 write_hold_i,
    // input arbiter
    output rsf_queue_counts_t                                                   enq_counts_o,
    input  logic                                                                plan_valid_i,
    input  rsf_plan_t                                                           plan_i,
    output logic                                                                credit_valid_o,
    output rsf_queue_counts_t                                                   credit_o,
    output logic              [NUM_CLASSES-1:0]                                 mc_head_valid_o,
    output logic              [NUM_CLASSES-1:0][    MAX_MODULES-1:0]            mc_head_oms_o,
    // transfer
    output rsf_read_tag_t     [          N-1:0][BANKS_PER_GROUP-1:0]            return_tag_o,
    output logic              [          N-1:0][BANKS_PER_GROUP-1:0][ROW_W-1:0] return_row_o,
    output rsf_link_plan_t                                                      link_plan_o,
    // registers and errors
    input  reg_req_t                                                            reg_req_i,
    output reg_rsp_t                                                            reg_rsp_o,
    output logic                                                                frozen_o,
    output logic                                                                parity_error_o,
    output logic                                                                write_drop_o
);

  localparam int unsigned CELLS = CFG.ib_cells;
  localparam int unsigned QUEUES = im_queues(CFG);
  localparam int unsigned ROWS = CELLS / N;
  localparam int unsigned ROW_AW = $clog2(ROWS);
  localparam int unsigned FREE_W = $clog2(ROWS + 1);
  localparam int unsigned CELLS_W = CELL_ADDR_W + 2;
  localparam int unsigned OCC_W = CELL_ADDR_W + 1;
  localparam int unsigned FRONT_W = $clog2(FRONT_CELLS + 1);
  localparam int unsigned DEQ_W = $clog2(PAGE_CELLS + 1);
  localparam int unsigned WRITES_W = $clog2(WRITES_PER_CYCLE + 1);
  localparam int unsigned READS_W = $clog2(N * BANKS_PER_GROUP + 1);
  localparam int unsigned LEAVE_W = $clog2(N + 2);

  // WINDOW
  // Read starts of a slot run from phase 3 to phase 2, so window cycle k falls in phase k - 1.
  // The phase steps by one every cycle, so the window cycles of this cycle and the next are
  // decoded one cycle early and the start table is read through registered one-hot selects.
  // This keeps phase_i off the write placement. The selects are wrong only in the first cycle
  // after reset, when the start table is still empty.
  logic [BANKS_PER_GROUP-1:0] window_now_q;
  logic [BANKS_PER_GROUP-1:0] window_next_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_now_q  <= '0;
      window_next_q <= '0;
    end else begin
      window_now_q  <= BANKS_PER_GROUP'(1) << WINDOW_W'(phase_i + 2'd2);
      window_next_q <= BANKS_PER_GROUP'(1) << WINDOW_W'(phase_i + 2'd3);
    end
  end

  function automatic rsf_read_start_t window_start(
      rsf_read_start_t [BANKS_PER_GROUP-1:0] group_starts, logic [BANKS_PER_GROUP-1:0] window);
    rsf_read_start_t start;
    start = '0;
    for (int unsigned cycle = 0; cycle < BANKS_PER_GROUP; cycle++) begin
      start = start | (group_starts[cycle] & {$bits(rsf_read_start_t){window[cycle]}});
    end
    return start;
  endfunction

  // FREEZE
  logic frozen_q;
  logic parity_error;
  logic write_parity_error;
  logic queue_parity_error;
  logic plan_parity_error;

  assign parity_error = write_parity_error || queue_parity_error || plan_parity_error;

  // A frozen buffer keeps finding the same bad pointer, so only the first cycle is counted
  // and reported. The gate reads the port copy of the freeze, which has a small load.
  logic frozen_port_q;
  logic parity_event;
  assign parity_event = parity_error && !frozen_port_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else if (parity_error) begin
      frozen_q <= 1'b1;
    end
  end

  // frozen_q drives the enables of every queue, so the ports have their own copy. It is written
  // as an OR rather than an enable to keep synthesis from merging the two flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_port_q <= 1'b0;
    end else begin
      frozen_port_q <= frozen_q || parity_error;
    end
  end

  // Placement decisions (phases 3, 0 and 1, not frozen) are registered a cycle ahead. The reset
  // value assumes the first cycle after reset is not phase 2. After an IM restart in phase 2 a
  // cell may be placed in that one cycle, which is harmless because the start table is empty.
  logic decide_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_q <= 1'b1;
    end else begin
      decide_q <= !(frozen_q || parity_error) && phase_i != 2'd1;
    end
  end

  // READ PLAN
  rsf_queue_entry_t [QUEUES-1:0][PAGE_CELLS-1:0] front;
  logic [QUEUES-1:0][FRONT_W-1:0] front_count;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_count;
  logic [QUEUES-1:0][DEQ_W-1:0] deq_markers;
  logic [MOD_W+1:0] mc_no_path;
  logic [MOD_W:0] om_drops;
  rsf_read_start_t [N-1:0][BANKS_PER_GROUP-1:0] starts;
  logic starts_slot;

  rsf_input_buffer_plan #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_plan (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .im_index_i    (im_index_i),
      .phase_i       (phase_i),
      .enable_i      (!frozen_q),
      .mask_i        (mask_i),
      .plan_valid_i  (plan_valid_i),
      .plan_i        (plan_i),
      .front_i       (front),
      .front_count_i (front_count),
      .deq_count_o   (deq_count),
      .deq_markers_o (deq_markers),
      .credit_valid_o(credit_valid_o),
      .credit_o      (credit_o),
      .starts_o      (starts),
      .starts_slot_o (starts_slot),
      .link_plan_o   (link_plan_o),
      .parity_error_o(plan_parity_error),
      .mc_no_path_o  (mc_no_path),
      .om_drops_o    (om_drops)
  );

  // WRITE HOLD
  // The test hold is registered, so it acts from the next cycle and stays off the placement.
  logic [N-1:0] write_hold_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_hold_q <= '0;
    end else begin
      write_hold_q <= write_hold_i;
    end
  end

  // READ STARTS
  logic [N-1:0] read_valid;
  logic [N-1:0] read_release;
  logic [N-1:0] read_send;
  logic [N-1:0] read_mcast;
  logic [N-1:0][MAX_MODULES-1:0] read_copies;
  logic [N-1:0][ROW_AW-1:0] read_row;
  logic [N-1:0][LINK_W-1:0] read_link;
  logic [N-1:0][LPORT_W-1:0] read_lport;
  logic [N-1:0] write_blocked;

  for (genvar group = 0; group < N; group++) begin : g_read
    rsf_read_start_t start_now;
    logic [BANKS_PER_GROUP-1:0] valid_next;

    assign start_now = window_start(starts[group], window_now_q);
    assign read_valid[group] = start_now.valid;
    assign read_release[group] = start_now.valid && start_now.release_row;
    assign read_send[group] = start_now.send;
    assign read_mcast[group] = start_now.mcast;
    assign read_copies[group] = start_now.copies;
    assign read_row[group] = start_now.addr[ROW_AW-1:0];
    assign read_link[group] = start_now.link;
    assign read_lport[group] = start_now.lport;

    for (genvar cycle = 0; cycle < BANKS_PER_GROUP; cycle++) begin : g_cycle
      assign valid_next[cycle] = starts[group][cycle].valid;
    end

    assign write_blocked[group] = (valid_next & window_next_q) != '0 || write_hold_q[group];
  end

  // Rows of broken packets are freed in cycles without a releasing read in their group.
  logic [N-1:0] packet_free;
  logic [N-1:0][ROW_AW-1:0] packet_free_row;
  logic [N-1:0][LPORT_W-1:0] packet_free_port;
  logic [N-1:0] free_push;
  logic [N-1:0][ROW_AW-1:0] free_row;

  for (genvar group = 0; group < N; group++) begin : g_free
    assign free_push[group] = read_release[group] || packet_free[group];
    assign free_row[group] = packet_free[group] ? packet_free_row[group] : read_row[group];
  end

  // WRITE PLACEMENT
  rsf_cell_meta_t [N-1:0] cell_meta;
  logic [N-1:0] write_valid;
  logic [N-1:0][LPORT_W-1:0] write_port;
  logic [N-1:0][ROW_AW-1:0] write_row;
  logic [N-1:0][FREE_W-1:0] open_rows;
  logic [N-1:0][FREE_W-1:0] free_rows;
  logic [WRITES_PER_CYCLE-1:0] enq_valid;
  logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] enq_queue;
  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry;
  logic [WRITES_W-1:0] written;
  logic [N-1:0] drop;
  logic dropped;
  logic [IM_QUEUES-1:0] tail_open;
  logic [IM_QUEUES-1:0] tail_open_next;
  logic [N-1:0] hold_room;

  for (genvar port = 0; port < N; port++) begin : g_meta
    assign cell_meta[port] = cell_i[port].meta;
  end

  rsf_input_buffer_write #(
      .CFG(CFG)
  ) u_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .decide_i        (decide_q),
      .cell_valid_i    (cell_valid_i),
      .cell_meta_i     (cell_meta),
      .cell_ready_o    (cell_ready_o),
      .tail_open_i     (tail_open),
      .tail_open_next_i(tail_open_next),
      .hold_room_i     (hold_room),
      .read_busy_i     (write_blocked),
      .free_push_i     (free_push),
      .free_row_i      (free_row),
      .start_valid_o   (write_valid),
      .start_port_o    (write_port),
      .start_row_o     (write_row),
      .open_rows_o     (open_rows),
      .free_rows_o     (free_rows),
      .enq_valid_o     (enq_valid),
      .enq_queue_o     (enq_queue),
      .enq_entry_o     (enq_entry),
      .written_o       (written),
      .drop_o          (drop),
      .dropped_o       (dropped),
      .parity_error_o  (write_parity_error)
  );

  // ERROR INJECTION
  // Each request waits for the next cell. A row error goes to bank 0 of the lowest group that
  // starts a write, and a pointer error to the parity of the first queue entry linked.
  logic [ROW_W-1:0] inject_row_flip;
  logic inject_pointer;
  logic [N-1:0] row_target;
  logic [WRITES_PER_CYCLE-1:0] entry_target;
  logic row_taken;
  logic entry_taken;
  logic [N-1:0][ROW_W-1:0] row_flip;
  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] link_entry;

  always_comb begin
    row_target = '0;
    for (int unsigned group = 0; group < N; group++) begin
      if (write_valid[group] && row_target == '0) begin
        row_target[group] = 1'b1;
      end
    end
    entry_target = '0;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      if (enq_valid[slot] && entry_target == '0) begin
        entry_target[slot] = 1'b1;
      end
    end
  end

  assign row_taken   = write_valid != '0;
  assign entry_taken = enq_valid != '0;

  rsf_ram_inject u_inject (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ram_inject_i  (ram_inject_i),
      .row_taken_i   (row_taken),
      .entry_taken_i (entry_taken),
      .row_flip_o    (inject_row_flip),
      .pointer_flip_o(inject_pointer)
  );

  always_comb begin
    for (int unsigned group = 0; group < N; group++) begin
      row_flip[group] = '0;
      if (row_target[group]) begin
        row_flip[group] = inject_row_flip;
      end
    end
  end

  always_comb begin
    link_entry = enq_entry;
    for (int unsigned slot = 0; slot < WRITES_PER_CYCLE; slot++) begin
      link_entry[slot].parity = enq_entry[slot].parity
                             ^ (inject_pointer && entry_target[slot]);
    end
  end

  // QUEUES
  logic [CELLS_W-1:0] queue_cells;
  logic [WRITES_W-1:0] packet_discards;
  rsf_seg_info_t [WRITES_PER_CYCLE-1:0] enq_seg;

  // segment fields, the user field of the cell header
  for (genvar slot = 0; slot < WRITES_PER_CYCLE; slot++) begin : g_seg
    assign enq_seg[slot] = rsf_seg_info_t'(cell_i[32'(enq_entry[slot].lport)%N].beats[0][111:32]);
  end

  logic [NUM_CLASSES-1:0][WRITES_W-1:0] mc_enq;
  logic [NUM_CLASSES-1:0][CELLS_W-1:0] mc_closed;

  rsf_input_buffer_queues #(
      .CFG   (CFG),
      .PACKET(PACKET)
  ) u_queues (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .enable_i        (!frozen_q),
      .enq_valid_i     (enq_valid),
      .enq_queue_i     (enq_queue),
      .enq_entry_i     (link_entry),
      .enq_seg_i       (enq_seg),
      .free_busy_i     (read_release),
      .free_valid_o    (packet_free),
      .free_row_o      (packet_free_row),
      .free_port_o     (packet_free_port),
      .discards_o      (packet_discards),
      .deq_count_i     (deq_count),
      .deq_markers_i   (deq_markers),
      .front_o         (front),
      .front_count_o   (front_count),
      .enq_counts_o    (enq_counts_o),
      .mc_head_valid_o (mc_head_valid_o),
      .mc_head_oms_o   (mc_head_oms_o),
      .tail_open_o     (tail_open),
      .tail_open_next_o(tail_open_next),
      .hold_room_o     (hold_room),
      .cells_o         (queue_cells),
      .mc_enq_o        (mc_enq),
      .mc_closed_o     (mc_closed),
      .parity_error_o  (queue_parity_error)
  );

  // BANKS
  rsf_input_buffer_banks #(
      .CFG(CFG)
  ) u_banks (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .cell_i       (cell_i),
      .write_valid_i(write_valid),
      .write_port_i (write_port),
      .write_row_i  (write_row),
      .write_flip_i (row_flip),
      .read_valid_i (read_valid),
      .read_send_i  (read_send),
      .read_row_i   (read_row),
      .read_link_i  (read_link),
      .read_copies_i(read_copies),
      .read_slot_i  (starts_slot),
      .return_tag_o (return_tag_o),
      .return_row_o (return_row_o)
  );

  // OCCUPANCY
  // A cell counts against its port from the admit pulse until its read starts or it is dropped.
  logic [N-1:0][LEAVE_W-1:0] port_leaving;
  logic [MAX_PORTS_PER_MODULE-1:0][OCC_W-1:0] port_cells_q;
  logic [OCC_W-1:0] used_q;
  logic [OCC_W-1:0] min_free_q;
  logic [OCC_W-1:0] admitted;
  logic [OCC_W-1:0] leaving;
  logic [READS_W-1:0] reads_now;
  logic [OCC_W-1:0] lowest_free;

  // Fullest group by a tree of pairwise minima, so eight groups take three compares in a row
  // rather than seven. Node n has the children 2n and 2n + 1, and the leaves past N are full.
  localparam int unsigned MIN_LEAVES = 1 << $clog2(N);
  logic [2*MIN_LEAVES-1:0][OCC_W-1:0] min_tree;

  always_comb begin
    min_tree = '0;
    for (int unsigned leaf = 0; leaf < MIN_LEAVES; leaf++) begin
      min_tree[MIN_LEAVES+leaf] = (leaf < N) ? OCC_W'(open_rows[leaf]) : OCC_W'(ROWS);
    end
    for (int node = int'(MIN_LEAVES) - 1; node >= 1; node--) begin
      min_tree[node] = (min_tree[2*node+1] < min_tree[2*node]) ? min_tree[2*node+1]
                                                               : min_tree[2*node];
    end
    lowest_free = min_tree[1];
  end

  always_comb begin
    port_leaving = '0;
    leaving = '0;
    admitted = '0;
    reads_now = '0;
    for (int unsigned port = 0; port < N; port++) begin
      port_leaving[port] = LEAVE_W'(drop[port]);
      for (int unsigned group = 0; group < N; group++) begin
        if (read_release[group] && 32'(read_lport[group]) == port) begin
          port_leaving[port] = port_leaving[port] + 1'b1;
        end
        if (packet_free[group] && 32'(packet_free_port[group]) == port) begin
          port_leaving[port] = port_leaving[port] + 1'b1;
        end
      end
      leaving  = leaving + OCC_W'(port_leaving[port]);
      admitted = admitted + OCC_W'(admit_i[port]);
    end
    for (int unsigned group = 0; group < N; group++) begin
      reads_now = reads_now + READS_W'(read_release[group]);
    end
  end

  // Multicast cells from their link until their row is freed. The packet build counts them
  // from the close of their packet, because the rest of an open packet still needs admission.
  logic [OCC_W-1:0] mcast_cells_q;
  logic [OCC_W-1:0] mcast_in;
  logic [OCC_W-1:0] mcast_out;

  always_comb begin
    mcast_in  = '0;
    mcast_out = '0;
    for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
      mcast_in = mcast_in + (PACKET ? OCC_W'(mc_closed[cls]) : OCC_W'(mc_enq[cls]));
    end
    for (int unsigned group = 0; group < N; group++) begin
      mcast_out = mcast_out + OCC_W'(read_release[group] && read_mcast[group]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      port_cells_q  <= '0;
      used_q        <= '0;
      min_free_q    <= OCC_W'(ROWS);
      mcast_cells_q <= '0;
    end else begin
      mcast_cells_q <= mcast_cells_q + mcast_in - mcast_out;
      for (int unsigned port = 0; port < N; port++) begin
        port_cells_q[port] <= port_cells_q[port] + OCC_W'(admit_i[port])
                            - OCC_W'(port_leaving[port]);
      end
      used_q <= used_q + admitted - leaving;
      min_free_q <= lowest_free;
    end
  end

  assign occupancy_o = '{
          port_cells: port_cells_q,
          used: used_q,
          min_group_free: min_free_q,
          mcast_cells: mcast_cells_q
      };

  // CONSERVATION
  logic [READS_W-1:0] reads_pending_q;
  logic [READS_W-1:0] reads_planned;
  logic [CELLS_W-1:0] free_total;
  logic [CELLS_W-1:0] queued_total;
  logic [READS_W-1:0] reads_dequeued;

  always_comb begin
    reads_dequeued = '0;
    for (int unsigned queue = 0; queue < QUEUES; queue++) begin
      reads_dequeued = reads_dequeued + READS_W'(deq_count[queue]) - READS_W'(deq_markers[queue]);
    end
  end

  always_comb begin
    reads_planned = '0;
    free_total = '0;
    for (int unsigned group = 0; group < N; group++) begin
      free_total = free_total + CELLS_W'(free_rows[group]);
      for (int unsigned slot = 0; slot < BANKS_PER_GROUP; slot++) begin
        reads_planned = reads_planned
                      + READS_W'(starts[group][slot].valid && starts[group][slot].release_row);
      end
    end
  end

  // Cells dequeued by the read plan stay counted as queued until their read starts.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_pending_q <= '0;
    end else begin
      reads_pending_q <= reads_pending_q + reads_dequeued - reads_now;
    end
  end

  assign queued_total = queue_cells + CELLS_W'(reads_pending_q);

  // REGISTERS
  localparam logic [11:0] REG_WRITTEN = 12'h000;
  localparam logic [11:0] REG_DROPS = 12'h004;
  localparam logic [11:0] REG_PARITY = 12'h008;
  localparam logic [11:0] REG_FREE = 12'h00c;
  localparam logic [11:0] REG_QUEUED = 12'h010;
  localparam logic [11:0] REG_STATUS = 12'h014;
  localparam logic [11:0] REG_MC_NO_PATH = 12'h018;
  localparam logic [11:0] REG_OM_DROPS = 12'h01c;
  localparam logic [11:0] REG_PKT_DISCARDS = 12'h020;

  logic [31:0] written_count;
  logic [31:0] drop_count;
  logic [31:0] parity_count;
  logic [31:0] no_path_count;
  logic [31:0] om_drop_count;
  logic [31:0] pkt_discard_count;
  logic reg_write;
  logic [LEAVE_W-1:0] drops_now;
  reg_rsp_t reg_rsp_q;

  assign reg_write = reg_req_i.valid && reg_req_i.write;

  // The unit select and the write data of the window are not needed here.
  logic unused_reg_bits;
  assign unused_reg_bits = ^{reg_req_i.addr[15:12], reg_req_i.wdata};

  always_comb begin
    drops_now = '0;
    for (int unsigned port = 0; port < N; port++) begin
      drops_now = drops_now + LEAVE_W'(drop[port]);
    end
  end

  // WRITTEN CELLS
  // written counts the cells placed in the previous cycle, which are linked in this one, so the
  // counter adder stays off the placement. A read adds this step still in flight, and a clear
  // empties the counter and keeps the step, so every read returns what a direct count would.
  logic written_clear;
  logic [31:0] written_base;
  logic [32:0] written_sum;

  assign written_clear = reg_write && reg_req_i.addr[11:0] == REG_WRITTEN;

  rsf_counter #(
      .STEP_W(WRITES_W)
  ) u_written_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(written_clear),
      .step_i (written_clear ? '0 : written),
      .value_o(written_base)
  );

  assign written_sum   = {1'b0, written_base} + 33'(written);
  assign written_count = written_sum[32] ? '1 : written_sum[31:0];

  rsf_counter #(
      .STEP_W(LEAVE_W)
  ) u_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_DROPS),
      .step_i (drops_now),
      .value_o(drop_count)
  );

  rsf_counter #(
      .STEP_W(1)
  ) u_parity_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_PARITY),
      .step_i (parity_event),
      .value_o(parity_count)
  );

  rsf_counter #(
      .STEP_W(MOD_W + 2)
  ) u_no_path_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_MC_NO_PATH),
      .step_i (mc_no_path),
      .value_o(no_path_count)
  );

  rsf_counter #(
      .STEP_W(MOD_W + 1)
  ) u_om_drop_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_OM_DROPS),
      .step_i (om_drops),
      .value_o(om_drop_count)
  );

  rsf_counter #(
      .STEP_W(WRITES_W)
  ) u_pkt_discard_count (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_req_i.addr[11:0] == REG_PKT_DISCARDS),
      .step_i (packet_discards),
      .value_o(pkt_discard_count)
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
          REG_WRITTEN: reg_rsp_q.rdata <= written_count;
          REG_DROPS:   reg_rsp_q.rdata <= drop_count;
          REG_PARITY:  reg_rsp_q.rdata <= parity_count;
          REG_FREE:    reg_rsp_q.rdata <= 32'(free_total);
          REG_QUEUED:  reg_rsp_q.rdata <= 32'(queued_total);
          REG_STATUS:  reg_rsp_q.rdata <= 32'(frozen_q);
          REG_MC_NO_PATH: reg_rsp_q.rdata <= no_path_count;
          REG_OM_DROPS: reg_rsp_q.rdata <= om_drop_count;
          REG_PKT_DISCARDS:
          if (PACKET) reg_rsp_q.rdata <= pkt_discard_count;
          else reg_rsp_q.error <= 1'b1;
          default:     reg_rsp_q.error <= 1'b1;
        endcase
      end
    end
  end

  assign reg_rsp_o = reg_rsp_q;
  assign frozen_o = frozen_port_q;
  assign parity_error_o = parity_event;
  assign write_drop_o = dropped;

  // ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); a_conservation :
  assert property (32'(free_total) + 32'(queued_total) == CELLS);
  a_used_bound :
  assert property (32'(used_q) <= CELLS);
  // Open packets of the packet build close on top of the admission limit.
  localparam int unsigned MCAST_BOUND = mcast_limit(CFG) + (PACKET ? N * pkt_max_cells(CFG) : 0);
  a_mcast_bound :
  assert property (32'(mcast_cells_q) <= MCAST_BOUND);
  a_mcast_within_used :
  assert property (mcast_cells_q <= used_q);
  // The plan's dequeue lands at the end of phase 3, together with the first read starts.
  a_pending_drained :
  assert property (phase_i == 2'd3 |-> 32'(reads_pending_q) + 32'(reads_dequeued)
      == 32'(reads_planned));
  a_frozen_sticky :
  assert property (frozen_q |=> frozen_q);
  a_frozen_port :
  assert property (frozen_port_q == frozen_q);
  a_write_drop_port :
  assert property (dropped == (drops_now != '0));
  a_window_ahead :
  assert property ($past(rst_ni)
      |-> window_now_q == BANKS_PER_GROUP'(1) << WINDOW_W'(phase_i + 2'd1)
      && window_next_q == BANKS_PER_GROUP'(1) << WINDOW_W'(phase_i + 2'd2));
  a_decide_ahead :
  assert property (!$past(rst_ni) || decide_q == (!frozen_q && phase_i != 2'd2));
  a_register_answer :
  assert property (reg_req_i.valid |=> reg_rsp_o.ready);
  a_one_row_flip :
  assert property ($onehot0(row_target) && row_taken == (row_target != '0));
  a_one_entry_flip :
  assert property ($onehot0(entry_target) && entry_taken == (entry_target != '0));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
