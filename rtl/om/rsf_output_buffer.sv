// Output-module shared cell buffer with per-port queues, read-ahead and xoff.
module rsf_output_buffer
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG       = RSF_CFG_FULL,
    parameter  type         reg_req_t = rsf_reg_req_t,
    parameter  type         reg_rsp_t = rsf_reg_rsp_t,
    parameter  bit          PACKET    = 1'b0,                   // descriptors and reads by address
    localparam int unsigned L         = CFG.modules + CFG.cms,
    localparam int unsigned N         = CFG.ports_per_module,
    localparam int unsigned ERR_W     = MAX_LINKS + 4,
    localparam int unsigned ADDR_W    = $clog2(CFG.ob_cells)
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic            [      MOD_W-1:0] om_index_i,
    input  rsf_ram_inject_t                   ram_inject_i,
    input  logic            [            1:0] phase_i,
    input  rsf_ctrl_t                         ctrl_i,
    input  rsf_link_beat_t                    link_i         [L],
    output logic            [NUM_CLASSES-1:0] xoff_o,
    output logic                              beat_valid_o   [N],
    input  logic                              beat_ready_i   [N],
    output logic            [     BEAT_W-1:0] beat_data_o    [N],
    output logic            [     SIDE_W-1:0] beat_side_o    [N],
    output logic                              beat_last_o    [N],
    output logic                              desc_valid_o   [N],
    input  logic                              desc_ready_i   [N],
    output rsf_pkt_desc_t                     desc_o         [N],
    input  logic                              read_valid_i   [N],
    output logic                              read_ready_o   [N],
    input  logic            [     ADDR_W-1:0] read_addr_i    [N],
    input  logic                              release_valid_i[N],
    output logic                              release_ready_o[N],
    input  logic            [     ADDR_W-1:0] release_addr_i [N],
    input  reg_req_t                          reg_req_i,
    output reg_rsp_t                          reg_rsp_o,
    output logic            [      ERR_W-1:0] err_o,
    output logic                              drained_o
);

  // ---------------------------------------------------------------- SIZES
  localparam int unsigned G = N;  // bank groups
  localparam int unsigned CAPACITY = CFG.ob_cells;
  localparam int unsigned ROWS = CAPACITY / G;
  localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned CELL_COUNT_W = ADDR_W + 1;
  localparam int unsigned FREE_W = $clog2(ROWS + 1);
  localparam int unsigned PORT_IW = $clog2(N);
  localparam int unsigned TX_CELLS = 4;
  localparam int unsigned TX_W = $clog2(TX_CELLS);
  localparam int unsigned BANKS = G * BANKS_PER_GROUP;
  localparam int unsigned LINK_SLOTS = 2 ** LINK_W;  // link numbers as the schedule carries them
  localparam int unsigned K = CFG.modules;
  localparam int unsigned REF_W = $clog2(MAX_PORTS_PER_MODULE + 1);

  if (CAPACITY % (G * PAGE_CELLS) != 0 || N > MAX_PORTS_PER_MODULE) begin : g_size_check
    $error("rsf_output_buffer needs ob_cells a multiple of 8 * ports_per_module");
  end

  typedef struct packed {
    logic                  valid;
    logic                  write;
    logic [ROW_ADDR_W-1:0] row;
    logic [LINK_W-1:0]     link;
    logic                  buffer;
    logic [PORT_IW-1:0]    port;
    logic [TX_W-1:0]       slot;
    logic                  cls;
  } start_t;

  logic frozen_q;  // set by the first parity error

  // ---------------------------------------------------------------- LOCAL PHASE
  // The starts, appends and dequeues select by a local copy of the phase, because phase_i comes
  // late and fans out to every queue. The copy follows phase_i from the cycle after reset on. In
  // that first cycle it can differ after an OM restart, but every write, read and request is
  // still idle then.
  logic [1:0] phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= '0;
    end else begin
      phase_q <= phase_i + 2'd1;
    end
  end

  // ---------------------------------------------------------------- INPUT STAGE
  localparam int unsigned GAP_W = SEQ_W + $clog2(K + 1);

  logic slot_parity;
  logic [ROW_W-1:0] link_rows[LINK_SLOTS][2*BEATS];
  logic [L-1:0] present;
  logic [L-1:0] good;
  logic [L-1:0] crc_drop;
  logic [L-1:0] wrong_om;
  logic [L-1:0] link_error;
  logic links_idle;
  logic [LINK_SLOTS-1:0] good_by_number;
  logic [LINK_SLOTS-1:0] cls_by_number;
  logic [LINK_SLOTS-1:0] mcast_by_number;
  logic [LINK_SLOTS-1:0][N-1:0] ports_by_number;
  logic [LINK_SLOTS-1:0][REF_W-1:0] copies_by_number;
  logic [K-1:0] order_reordered;
  logic [K-1:0] order_resync;
  logic [GAP_W-1:0] gap_total;

  rsf_output_buffer_input #(
      .CFG(CFG)
  ) u_input (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .om_index_i        (om_index_i),
      .phase_i           (phase_i),
      .link_i            (link_i),
      .slot_parity_o     (slot_parity),
      .link_rows_o       (link_rows),
      .present_o         (present),
      .good_o            (good),
      .crc_drop_o        (crc_drop),
      .wrong_om_o        (wrong_om),
      .link_error_o      (link_error),
      .links_idle_o      (links_idle),
      .good_by_number_o  (good_by_number),
      .cls_by_number_o   (cls_by_number),
      .mcast_by_number_o (mcast_by_number),
      .ports_by_number_o (ports_by_number),
      .copies_by_number_o(copies_by_number),
      .reordered_o       (order_reordered),
      .resync_o          (order_resync),
      .gap_total_o       (gap_total)
  );

  // ---------------------------------------------------------------- QUEUES
  logic [N-1:0][NUM_CLASSES-1:0][G-1:0] append;
  logic [N-1:0][NUM_CLASSES-1:0][G-1:0] append_flip;
  logic [G-1:0][ADDR_W-1:0] append_addr;
  logic [N-1:0][NUM_CLASSES-1:0] dequeue;
  logic [N-1:0][NUM_CLASSES-1:0] head_ready;
  logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr;
  logic [N-1:0][NUM_CLASSES-1:0] head_parity_ok;
  logic [N-1:0][NUM_CLASSES-1:0][CELL_COUNT_W-1:0] queue_count;
  logic [N-1:0][NUM_CLASSES-1:0] queue_parity_error;

  for (genvar p = 0; p < N; p++) begin : g_port_queues
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      rsf_output_buffer_queue #(
          .CFG(CFG)
      ) u_queue (
          .clk_i           (clk_i),
          .rst_ni          (rst_ni),
          .append_i        (append[p][c]),
          .append_addr_i   (append_addr),
          .append_flip_i   (append_flip[p][c]),
          .dequeue_i       (dequeue[p][c]),
          .head_ready_o    (head_ready[p][c]),
          .head_addr_o     (head_addr[p][c]),
          .head_parity_ok_o(head_parity_ok[p][c]),
          .count_o         (queue_count[p][c]),
          .parity_error_o  (queue_parity_error[p][c])
      );
    end
  end

  // ---------------------------------------------------------------- TRANSMIT FIFOS
  logic [N-1:0] reserve;
  logic [N-1:0] tx_room;
  logic [N-1:0][TX_W-1:0] tx_slot;
  logic [N-1:0] tx_drop;
  logic [N-1:0][TX_W:0] tx_cells;
  logic [BANKS-1:0] bank_read;  // read accesses, their words come a cycle later
  logic [BANKS-1:0][PORT_IW-1:0] bank_read_port;
  logic [BANKS-1:0][TX_W-1:0] bank_read_slot;
  logic [ROW_W-1:0] bank_word[BANKS];
  logic [N-1:0][1:0] tx_corrected;

  for (genvar p = 0; p < N; p++) begin : g_tx
    rsf_output_buffer_tx #(
        .CFG     (CFG),
        .PORT    (p),
        .TX_CELLS(TX_CELLS)
    ) u_tx (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .reserve_i     (reserve[p]),
        .room_o        (tx_room[p]),
        .reserve_slot_o(tx_slot[p]),
        .bank_valid_i  (bank_read),
        .bank_port_i   (bank_read_port),
        .bank_slot_i   (bank_read_slot),
        .bank_word_i   (bank_word),
        .corrected_o   (tx_corrected[p]),
        .beat_valid_o  (beat_valid_o[p]),
        .beat_ready_i  (beat_ready_i[p]),
        .beat_data_o   (beat_data_o[p]),
        .beat_side_o   (beat_side_o[p]),
        .beat_last_o   (beat_last_o[p]),
        .drop_o        (tx_drop[p]),
        .cells_o       (tx_cells[p])
    );
  end

  // ---------------------------------------------------------------- READ PLAN
  logic head_parity_error;
  logic [N-1:0] planned;
  logic [G-1:0][SLOT_CYCLES-1:0] plan_busy_q;
  start_t [G-1:0][SLOT_CYCLES-1:0] plan_read_q;
  logic [G-1:0][SLOT_CYCLES-1:0] active_busy_q;
  start_t [G-1:0][SLOT_CYCLES-1:0] active_read_q;
  logic [CELL_COUNT_W-1:0] reads_pending_q;
  logic [G-1:0] read_start;

  logic [N-1:0][NUM_CLASSES-1:0] plan_dequeue;
  logic plan_parity_error;
  logic [N-1:0] read_taken;
  logic [N-1:0] release_taken;

  if (PACKET) begin : g_packet_plan
    rsf_output_buffer_desc_plan #(
        .CFG     (CFG),
        .start_t (start_t),
        .TX_CELLS(TX_CELLS)
    ) u_desc_plan (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .phase_i        (phase_i),
        .frozen_i       (frozen_q),
        .tx_room_i      (tx_room),
        .tx_slot_i      (tx_slot),
        .read_valid_i   (read_valid_i),
        .read_ready_o   (read_ready_o),
        .read_addr_i    (read_addr_i),
        .release_valid_i(release_valid_i),
        .release_ready_o(release_ready_o),
        .release_addr_i (release_addr_i),
        .read_start_i   (read_start),
        .planned_o      (planned),
        .read_taken_o   (read_taken),
        .release_taken_o(release_taken),
        .plan_busy_o    (plan_busy_q),
        .plan_read_o    (plan_read_q),
        .active_busy_o  (active_busy_q),
        .active_read_o  (active_read_q),
        .reads_pending_o(reads_pending_q)
    );

    assign plan_dequeue      = '0;
    assign plan_parity_error = 1'b0;
  end else begin : g_cell_plan
    rsf_output_buffer_read_plan #(
        .CFG     (CFG),
        .start_t (start_t),
        .TX_CELLS(TX_CELLS)
    ) u_read_plan (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .phase_i            (phase_q),
        .frozen_i           (frozen_q),
        .tx_room_i          (tx_room),
        .tx_slot_i          (tx_slot),
        .head_ready_i       (head_ready),
        .head_addr_i        (head_addr),
        .head_parity_ok_i   (head_parity_ok),
        .read_start_i       (read_start),
        .dequeue_o          (plan_dequeue),
        .planned_o          (planned),
        .head_parity_error_o(plan_parity_error),
        .plan_busy_o        (plan_busy_q),
        .plan_read_o        (plan_read_q),
        .active_busy_o      (active_busy_q),
        .active_read_o      (active_read_q),
        .reads_pending_o    (reads_pending_q)
    );

    always_comb begin
      for (int p = 0; p < N; p++) begin
        read_ready_o[p]    = 1'b0;
        release_ready_o[p] = 1'b0;
      end
    end

    assign read_taken    = '0;
    assign release_taken = '0;
  end

  assign reserve = planned;

  // ---------------------------------------------------------------- FREE ROWS
  logic [G-1:0] row_pop;
  logic [G-1:0] row_available;
  logic [G-1:0][ROW_ADDR_W-1:0] row_head;
  logic [G-1:0][FREE_W-1:0] row_count;
  logic [G-1:0] row_parity_error;
  logic [G-1:0][ROW_ADDR_W-1:0] freed_row;
  logic [G-1:0] row_free;

  for (genvar g = 0; g < G; g++) begin : g_free_rows
    rsf_output_buffer_free_list #(
        .ITEMS(ROWS),
        .FIRST(0)
    ) u_free_rows (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .push_i        (row_free[g]),
        .push_item_i   (freed_row[g]),
        .pop_i         (row_pop[g]),
        .available_o   (row_available[g]),
        .head_o        (row_head[g]),
        .count_o       (row_count[g]),
        .parity_error_o(row_parity_error[g])
    );
  end

  // ---------------------------------------------------------------- WRITE PLACEMENT
  logic [SLOT_CYCLES-1:0][G-1:0] place_write;
  logic [SLOT_CYCLES-1:0][G-1:0][LINK_W-1:0] place_link;
  logic [L-1:0] placed;
  logic [G-1:0][FREE_W-1:0] free_estimate;

  // Rows still owed to writes of the window in progress are taken off the free count.
  always_comb begin
    for (int g = 0; g < G; g++) begin
      int unsigned owed;
      owed = 0;
      for (int p = 1; p < SLOT_CYCLES; p++) owed += 32'(place_write[p][g]);
      free_estimate[g] = (32'(row_count[g]) > owed) ? row_count[g] - FREE_W'(owed) : '0;
    end
  end

  rsf_output_buffer_place #(
      .CFG(CFG)
  ) u_place (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .phase_i     (phase_i),
      .enable_i    (!frozen_q),
      .present_i   (present),
      .read_busy_i (plan_busy_q),
      .free_i      (free_estimate),
      .write_o     (place_write),
      .write_link_o(place_link),
      .placed_o    (placed)
  );

  // ---------------------------------------------------------------- PLACED WRITES BY PHASE
  // The tags of the writes placed for every phase are looked up before the phase select, so the
  // phase only picks one of four results for the starts, appends and counts.
  logic [SLOT_CYCLES-1:0][G-1:0] phase_write;  // placed on a good cell
  logic [SLOT_CYCLES-1:0][G-1:0][N-1:0] phase_ports;
  logic [SLOT_CYCLES-1:0][G-1:0] phase_cls;
  logic [SLOT_CYCLES-1:0][G-1:0] phase_mcast;
  logic [SLOT_CYCLES-1:0][G-1:0][REF_W-1:0] phase_copies;

  always_comb begin
    for (int cycle = 0; cycle < SLOT_CYCLES; cycle++) begin
      for (int g = 0; g < G; g++) begin
        logic [LINK_W-1:0] link;
        link = place_link[cycle][g];
        phase_write[cycle][g] = place_write[cycle][g] && good_by_number[link];
        phase_ports[cycle][g] = ports_by_number[link];
        phase_cls[cycle][g] = cls_by_number[link];
        phase_mcast[cycle][g] = mcast_by_number[link];
        phase_copies[cycle][g] = copies_by_number[link];
      end
    end
  end

  // ---------------------------------------------------------------- GROUP STARTS AND BANKS
  // A start in cycle t uses bank b of its group in cycle t + b.
  start_t [G-1:0] start;
  start_t [G-1:0][BANKS_PER_GROUP-1:1] history_q;
  logic [G-1:0] write_start;
  logic [G-1:0][ROW_W-1:0] row_flip;  // error injection into bank 0

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic [LINK_W-1:0] link;
      link = place_link[phase_q][g];
      read_start[g] = active_busy_q[g][phase_q];
      freed_row[g] = active_read_q[g][phase_q].row;
      write_start[g] = phase_write[phase_q][g] && !frozen_q;
      row_pop[g] = write_start[g];
      if (read_start[g]) begin
        start[g] = active_read_q[g][phase_q];
      end else begin
        start[g] = '{
            valid: write_start[g],
            write: 1'b1,
            row: row_head[g],
            link: link,
            buffer: slot_parity,
            port: '0,
            slot: '0,
            cls: phase_cls[phase_q][g]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      history_q <= '0;
    end else begin
      for (int g = 0; g < G; g++) begin
        history_q[g][1] <= start[g];
        for (int b = 2; b < BANKS_PER_GROUP; b++) history_q[g][b] <= history_q[g][b-1];
      end
    end
  end

  // Write row of every bank
  logic [LINK_W-1:0] bank_link[BANKS];
  logic [ROW_W-1:0] bank_write_row[BANKS];

  rsf_output_buffer_write_rows #(
      .CFG(CFG)
  ) u_write_rows (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_parity_i(slot_parity),
      .link_rows_i  (link_rows),
      .bank_link_i  (bank_link),
      .write_row_o  (bank_write_row)
  );

  for (genvar g = 0; g < G; g++) begin : g_group
    for (genvar b = 0; b < BANKS_PER_GROUP; b++) begin : g_bank
      start_t access;
      logic   unused_access;

      if (b == 0) begin : g_first
        assign access = start[g];
      end else begin : g_later
        assign access = history_q[g][b];
      end

      assign unused_access = ^{access.cls, access.buffer};
      assign bank_link[g*BANKS_PER_GROUP+b] = access.link;

      rsf_ram_sp #(
          .WIDTH(ROW_W),
          .DEPTH(ROWS)
      ) u_bank (
          .clk_i  (clk_i),
          .req_i  (access.valid),
          .we_i   (access.write),
          .addr_i (access.row),
          .wdata_i(bank_write_row[g*BANKS_PER_GROUP+b] ^ ((b == 0) ? row_flip[g] : '0)),
          .rdata_o(bank_word[g*BANKS_PER_GROUP+b])
      );

      assign bank_read[g*BANKS_PER_GROUP+b]      = access.valid && !access.write;
      assign bank_read_port[g*BANKS_PER_GROUP+b] = access.port;
      assign bank_read_slot[g*BANKS_PER_GROUP+b] = access.slot;
    end
  end

  // ---------------------------------------------------------------- ENQUEUE
  // A cell joins the queue of each of its ports in the cycle its write starts, so the queue
  // order is the start order, which follows link order.
  logic [G-1:0][N-1:0] write_ports;
  logic [G-1:0] write_cls;
  logic [G-1:0] write_mcast;
  logic [G-1:0][REF_W-1:0] write_copies;
  logic [G-1:0][ROW_DATA_W-1:0] write_word;  // bank 0 word of a write start
  logic [G-1:0][1:0] write_flip;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      logic [LINK_W-1:0] link;
      link = place_link[phase_q][g];
      append_addr[g] = {GROUP_IW'(g), row_head[g]};
      write_ports[g] = phase_ports[phase_q][g];
      write_cls[g] = phase_cls[phase_q][g];
      write_mcast[g] = phase_mcast[phase_q][g];
      write_copies[g] = phase_copies[phase_q][g];
      write_word[g] = link_rows[link][{slot_parity, 2'd0}][ROW_DATA_W-1:0];
      write_flip[g] = row_flip[g][1:0];
      for (int p = 0; p < N; p++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          append[p][c][g] = write_start[g] && write_ports[g][p] && 32'(write_cls[g]) == c;
        end
      end
    end
  end

  // ---------------------------------------------------------------- REFERENCE COUNTS
  // A row holds one copy per port queue it joined and is freed at the start of its last read.
  logic [G-1:0] next_read;
  logic [G-1:0][ROW_ADDR_W-1:0] next_row;
  logic [G-1:0] read_last;

  always_comb begin
    for (int g = 0; g < G; g++) begin
      if (phase_q == 2'd3) begin
        next_read[g] = plan_busy_q[g][0];
        next_row[g]  = plan_read_q[g][0].row;
      end else begin
        next_read[g] = active_busy_q[g][phase_q+2'd1];
        next_row[g]  = active_read_q[g][phase_q+2'd1].row;
      end
    end
  end

  for (genvar g = 0; g < G; g++) begin : g_refs
    rsf_output_buffer_refs #(
        .CFG(CFG)
    ) u_refs (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .write_i    (write_start[g]),
        .write_row_i(row_head[g]),
        .copies_i   (write_copies[g]),
        .next_read_i(next_read[g]),
        .next_row_i (next_row[g]),
        .read_i     (read_start[g]),
        .read_row_i (freed_row[g]),
        .last_o     (read_last[g])
    );
  end

  assign row_free = read_last;

  // ---------------------------------------------------------------- ERROR INJECTION
  rsf_output_buffer_inject #(
      .CFG(CFG)
  ) u_inject (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .ram_inject_i (ram_inject_i),
      .write_start_i(write_start),
      .write_ports_i(write_ports),
      .write_cls_i  (write_cls),
      .row_flip_o   (row_flip),
      .append_flip_o(append_flip)
  );

  // ---------------------------------------------------------------- DESCRIPTORS
  logic [N-1:0][NUM_CLASSES-1:0] desc_dequeue;
  logic desc_parity_error;
  logic [G-1:0] start_cls;  // class of the row at a start by address
  logic [CELL_COUNT_W+2:0] held_copies;  // registered, in step with the rows-accounted sum

  if (PACKET) begin : g_packet_desc
    rsf_output_buffer_desc #(
        .CFG(CFG)
    ) u_desc (
        .clk_i              (clk_i),
        .rst_ni             (rst_ni),
        .phase_i            (phase_q),
        .frozen_i           (frozen_q),
        .write_start_i      (write_start),
        .write_row_i        (row_head),
        .write_word_i       (write_word),
        .write_flip_i       (write_flip),
        .write_cls_i        (write_cls),
        .head_ready_i       (head_ready),
        .head_addr_i        (head_addr),
        .head_parity_ok_i   (head_parity_ok),
        .dequeue_o          (desc_dequeue),
        .head_parity_error_o(desc_parity_error),
        .desc_valid_o       (desc_valid_o),
        .desc_ready_i       (desc_ready_i),
        .desc_o             (desc_o),
        .next_read_i        (next_read),
        .next_row_i         (next_row),
        .start_cls_o        (start_cls),
        .read_taken_i       (read_taken),
        .release_taken_i    (release_taken),
        .read_addr_i        (read_addr_i),
        .release_addr_i     (release_addr_i),
        .held_o             (held_copies)
    );
  end else begin : g_cell_desc
    logic unused_packet;

    always_comb begin
      unused_packet = ^{write_word, write_flip, read_taken, release_taken};
      for (int p = 0; p < N; p++) begin
        desc_valid_o[p] = 1'b0;
        desc_o[p]       = '0;
        unused_packet ^= ^{desc_ready_i[p], read_valid_i[p], read_addr_i[p], release_valid_i[p],
            release_addr_i[p]};
      end
    end

    assign desc_dequeue      = '0;
    assign desc_parity_error = 1'b0;
    assign start_cls         = '0;
    assign held_copies       = '0;
  end

  assign dequeue = PACKET ? desc_dequeue : plan_dequeue;
  assign head_parity_error = PACKET ? desc_parity_error : plan_parity_error;

  // ---------------------------------------------------------------- OCCUPANCY AND XOFF
  logic [CELL_COUNT_W+2:0] extra_copies;
  logic [CELL_COUNT_W+2:0] queued_cells;  // copies, up to n per row
  logic [CELL_COUNT_W-1:0] free_rows;
  logic [G-1:0] read_cls;
  logic guard_active;
  logic [CELL_COUNT_W+3:0] rows_accounted;
  logic [CELL_COUNT_W:0] rows_in_use;
  logic [CELL_COUNT_W-1:0] transmit_cells;

  always_comb begin
    for (int g = 0; g < G; g++) read_cls[g] = PACKET ? start_cls[g] : active_read_q[g][phase_q].cls;
  end

  rsf_output_buffer_occupancy #(
      .CFG     (CFG),
      .TX_CELLS(TX_CELLS)
  ) u_occupancy (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctrl_i          (ctrl_i),
      .write_start_i   (write_start),
      .write_cls_i     (write_cls),
      .write_copies_i  (write_copies),
      .read_start_i    (read_start),
      .read_last_i     (read_last),
      .read_cls_i      (read_cls),
      .queue_count_i   (queue_count),
      .row_count_i     (row_count),
      .tx_cells_i      (tx_cells),
      .reads_pending_i (reads_pending_q),
      .frozen_i        (frozen_q),
      .links_idle_i    (links_idle),
      .extra_copies_o  (extra_copies),
      .free_rows_o     (free_rows),
      .queued_cells_o  (queued_cells),
      .guard_o         (guard_active),
      .xoff_o          (xoff_o),
      .transmit_cells_o(transmit_cells),
      .rows_accounted_o(rows_accounted),
      .rows_in_use_o   (rows_in_use),
      .drained_o       (drained_o)
  );

  // Rows accounted with the held copies. Without them the registered sum goes below zero once
  // the ports hold more copies of shared rows than there are rows, so both are added at the
  // width of that sum and the result wraps back to the capacity.
  logic [CELL_COUNT_W+3:0] accounted;

  assign accounted = rows_accounted + (CELL_COUNT_W + 4)'(held_copies);

  // ---------------------------------------------------------------- FATAL ERRORS
  logic parity_error;

  assign parity_error = head_parity_error || queue_parity_error != '0 || row_parity_error != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frozen_q <= 1'b0;
    end else if (parity_error) begin
      frozen_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------- EVENTS AND REGISTERS
  rsf_output_buffer_events #(
      .CFG      (CFG),
      .reg_req_t(reg_req_t),
      .reg_rsp_t(reg_rsp_t)
  ) u_events (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .phase_i       (phase_i),
      .write_start_i (write_start),
      .write_mcast_i (write_mcast),
      .write_copies_i(write_copies),
      .good_i        (good),
      .placed_i      (placed),
      .crc_drop_i    (crc_drop),
      .wrong_om_i    (wrong_om),
      .link_error_i  (link_error),
      .corrected_i   (tx_corrected),
      .drop_i        (tx_drop),
      .parity_error_i(parity_error),
      .frozen_i      (frozen_q),
      .gap_total_i   (gap_total),
      .reordered_i   (order_reordered),
      .resync_i      (order_resync),
      .free_rows_i   (32'(free_rows)),
      .queued_i      (32'(queued_cells)),
      .xoff_i        ({22'b0, guard_active, frozen_q, 6'b0, xoff_o}),
      .accounted_i   (32'(accounted)),
      .transmit_i    (32'(transmit_cells)),
      .reg_req_i     (reg_req_i),
      .reg_rsp_o     (reg_rsp_o),
      .err_o         (err_o)
  );

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Every row is free or in use, and a row in use has as many copies as its reference count.
  // A pointer parity error dequeues a copy without its read, so the checks stop at the freeze.
  // held_copies counts the copies held in the cycle before, so the copy check takes the other
  // counts from that cycle.
  a_conservation :
  assert property (!frozen_q |-> 32'(accounted) == CAPACITY);
  a_rows_in_use :
  assert property (32'(free_rows) + 32'(rows_in_use) == CAPACITY);
  a_copies :
  assert property ($past(rst_ni && !frozen_q) |-> $past(32'(queued_cells) + 32'(reads_pending_q))
      + 32'(held_copies) == $past(32'(rows_in_use) + 32'(extra_copies)));

  // The local phase steps with phase_i.
  a_phase_copy :
  assert property ($past(rst_ni) |-> phase_q == phase_i);

  // A planned read always gets its start, and a write never takes a read's start.
  for (genvar g = 0; g < G; g++) begin : g_start_checks
    a_reserved_read_kept :
    assert property (read_start[g] |-> (start[g].valid || PACKET) && !start[g].write);
    a_write_not_on_read :
    assert property (read_start[g] |-> !place_write[phase_q][g]);
    a_row_for_write :
    assert property (write_start[g] |-> row_available[g]);
  end

  // A bank write takes the buffer of the slot parity at its start, from a link that exists,
  // because the write rows pick the buffer by beat and fold the link select to L.
  for (genvar g = 0; g < G; g++) begin : g_bank_checks
    for (genvar b = 0; b < BANKS_PER_GROUP; b++) begin : g_bank
      logic write;

      assign write = g_group[g].g_bank[b].access.valid && g_group[g].g_bank[b].access.write;

      if (b == 0) begin : g_now
        a_write_buffer :
        assert property (write |-> g_group[g].g_bank[b].access.buffer == slot_parity);
      end else begin : g_past
        a_write_buffer :
        assert property (write |-> g_group[g].g_bank[b].access.buffer == $past(slot_parity, b));
      end

      a_write_link :
      assert property (write |-> 32'(g_group[g].g_bank[b].access.link) < L);
    end
  end

  // No link brings two cells in one slot, so no link is written twice in a window.
  logic [L-1:0] link_written_once;
  // verilator lint_off UNUSEDSIGNAL
  logic [LINK_SLOTS-1:0] link_twice;  // numbers past L never come from the placement
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    logic [LINK_SLOTS-1:0] used;
    used       = '0;
    link_twice = '0;
    for (int p = 0; p < SLOT_CYCLES; p++) begin
      for (int g = 0; g < G; g++) begin
        if (place_write[p][g]) begin
          if (used[place_link[p][g]]) link_twice[place_link[p][g]] = 1'b1;
          used[place_link[p][g]] = 1'b1;
        end
      end
    end
  end

  assign link_written_once = ~link_twice[L-1:0];

  a_link_written_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) &link_written_once);

  a_pending_bound :
  assert property (32'(reads_pending_q) <= (PACKET ? 4 : 2) * N);
  a_extra_bound :
  assert property (32'(extra_copies) <= (N - 1) * 32'(rows_in_use));

  // A multicast write joins one queue per port of its tag, a unicast write exactly one.
  for (genvar g = 0; g < G; g++) begin : g_append_checks
    logic [N*NUM_CLASSES-1:0] joined;

    for (genvar p = 0; p < N; p++) begin : g_port
      for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
        assign joined[p*NUM_CLASSES+c] = append[p][c][g];
      end
    end

    a_copies_joined :
    assert property (write_start[g] |-> $countones(joined) == 32'(write_copies[g]));
    a_unicast_one_port :
    assert property (write_start[g] && !write_mcast[g] |-> write_copies[g] == REF_W'(1));
    a_nothing_without_write :
    assert property (!write_start[g] |-> joined == '0);
  end

  // verilator lint_on SYNCASYNCNET
`endif

endmodule
