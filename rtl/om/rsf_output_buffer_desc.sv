// Output-buffer descriptor stream of the packet build: queue heads handed out as addresses.
module rsf_output_buffer_desc
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG          = RSF_CFG_FULL,
    localparam int unsigned N            = CFG.ports_per_module,
    localparam int unsigned G            = N,
    localparam int unsigned ADDR_W       = $clog2(CFG.ob_cells),
    localparam int unsigned ROW_ADDR_W   = $clog2(CFG.ob_cells / G),
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input logic frozen_i,
    input logic [G-1:0] write_start_i,
    input logic [G-1:0][ROW_ADDR_W-1:0] write_row_i,
    input logic [G-1:0][ROW_DATA_W-1:0] write_word_i,  // bank 0 word
    input logic [G-1:0][1:0] write_flip_i,  // injected flips
    input logic [G-1:0] write_cls_i,
    input logic [N-1:0][NUM_CLASSES-1:0] head_ready_i,
    input logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr_i,
    input logic [N-1:0][NUM_CLASSES-1:0] head_parity_ok_i,
    output logic [N-1:0][NUM_CLASSES-1:0] dequeue_o,
    output logic head_parity_error_o,
    output logic desc_valid_o[N],
    input logic desc_ready_i[N],
    output rsf_pkt_desc_t desc_o[N],
    input logic [G-1:0] next_read_i,
    input logic [G-1:0][ROW_ADDR_W-1:0] next_row_i,
    output logic [G-1:0] start_cls_o,
    input logic [N-1:0] read_taken_i,
    input logic [N-1:0] release_taken_i,
    input logic [ADDR_W-1:0] read_addr_i[N],  // checks only
    input logic [ADDR_W-1:0] release_addr_i[N],  // checks only
    output logic [CELL_COUNT_W+2:0] held_o
);

  function automatic int unsigned check_bits(int unsigned width);
    int unsigned bits = 0;
    while ((1 << bits) < width + bits + 1) bits++;
    return bits + 1;
  endfunction

  localparam int unsigned ROWS = CFG.ob_cells / G;
  localparam int unsigned GROUP_IW = $clog2(G);
  localparam int unsigned PORT_IW = $clog2(N);
  localparam int unsigned SEG_W = 33;  // header bits 64:32
  localparam int unsigned SEG_LSB = 32;
  localparam int unsigned FIELDS_W = SIDE_W + SEG_W;
  localparam int unsigned CHECK_W = check_bits(FIELDS_W);
  localparam int unsigned WORD_W = FIELDS_W + CHECK_W;
  localparam int unsigned FIFO_DEPTH = 2;
  localparam int unsigned FIFO_W = $clog2(FIFO_DEPTH + 1);
  localparam int unsigned READS_PER_GROUP = SLOT_CYCLES;

  // ---------------------------------------------------------------- DESCRIPTOR WORDS
  // The tag and segment fields of every row are kept apart from the banks, so a descriptor takes
  // no bank start. The word gets its own SECDED and the same injected flips as the bank 0 row.
  logic [G-1:0][FIELDS_W-1:0] fields;
  logic [G-1:0][CHECK_W-1:0] fields_check;
  logic [G-1:0] store_q;
  logic [G-1:0][ROW_ADDR_W-1:0] store_row_q;
  logic [G-1:0][WORD_W-1:0] store_word_q;

  for (genvar g = 0; g < G; g++) begin : g_encode
    assign fields[g] = {write_word_i[g][BEAT_W+:SIDE_W], write_word_i[g][SEG_LSB+:SEG_W]};

    rsf_secded_enc #(
        .DATA_W(FIELDS_W)
    ) u_encode (
        .data_i (fields[g]),
        .check_o(fields_check[g])
    );
  end

  // The write lands one cycle after the write start, two cycles before the earliest read.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_q <= '0;
    end else begin
      store_q <= write_start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int g = 0; g < G; g++) begin
      store_row_q[g]  <= write_row_i[g];
      store_word_q[g] <= {fields_check[g], fields[g]} ^ WORD_W'(write_flip_i[g]);
    end
  end

  // ---------------------------------------------------------------- REQUESTS
  // Phase 0 takes each port's head, class 0 first, when the port has room for one more
  // descriptor. Phase 1 gives every group at most four reads, in port order from a rotating
  // start, and dequeues.
  logic [N-1:0] next_request;
  logic [N-1:0] next_cls;
  logic [N-1:0][ADDR_W-1:0] next_addr;
  logic [N-1:0] next_parity_ok;
  logic [N-1:0] request_q;
  logic [N-1:0] request_cls_q;
  logic [N-1:0][ADDR_W-1:0] request_addr_q;
  logic [PORT_IW-1:0] rotate_q;
  logic [N-1:0][FIFO_W-1:0] fifo_count_q;
  logic [N-1:0][FIFO_W-1:0] in_flight_q;  // planned, not yet in the FIFO
  logic [N-1:0] not_empty_q;  // fifo_count_q != 0, for a flopped desc_valid_o
  logic [N-1:0] taken;

  for (genvar p = 0; p < N; p++) begin : g_taken
    assign taken[p] = desc_valid_o[p] && desc_ready_i[p];
  end

  always_comb begin
    for (int p = 0; p < N; p++) begin
      next_request[p] = !frozen_i && (head_ready_i[p][0] || head_ready_i[p][1])
          && 32'(fifo_count_q[p]) + 32'(in_flight_q[p]) - 32'(taken[p]) < FIFO_DEPTH;
      next_cls[p] = !head_ready_i[p][0];
      next_addr[p] = head_ready_i[p][0] ? head_addr_i[p][0] : head_addr_i[p][1];
      next_parity_ok[p] = head_parity_ok_i[p][next_cls[p]];
    end
  end

  // request_q and request_cls_q are read only by the checks.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_q      <= '0;
      request_cls_q  <= '0;
      request_addr_q <= '0;
    end else if (phase_i == 2'd0) begin
      request_q      <= next_request;
      request_cls_q  <= next_cls;
      request_addr_q <= next_addr;
    end
  end

  // ---------------------------------------------------------------- GROUP LIMIT
  // The phase 1 dequeues are picked in phase 0 from the heads being latched and registered with
  // their parity, so dequeue_o and head_parity_error_o leave flops. This gives the pick of
  // phase 1 because rotate_q only moves at the end of phase 1 and a head that is not dequeued
  // keeps its address and parity. phase_i must step by one.
  logic [N-1:0][GROUP_IW-1:0] next_group;
  logic [N-1:0] pick;
  logic [N-1:0][1:0] pick_phase;
  logic [N-1:0][NUM_CLASSES-1:0] dequeue_q;  // high in phase 1 only
  logic [N-1:0][1:0] read_phase_q;
  logic [N-1:0] parity_ok_q;
  logic parity_error_q;
  logic [N-1:0] accept;
  logic [N-1:0] planned;
  logic [N-1:0][GROUP_IW-1:0] request_group;

  always_comb begin
    for (int p = 0; p < N; p++) begin
      next_group[p] = next_addr[p][ADDR_W-1-:GROUP_IW];
      request_group[p] = request_addr_q[p][ADDR_W-1-:GROUP_IW];
    end
    for (int p = 0; p < N; p++) begin
      int unsigned ahead;
      logic [PORT_IW-1:0] my_turn;
      ahead   = 0;
      my_turn = PORT_IW'(p) - rotate_q;
      for (int o = 0; o < N; o++) begin
        if (next_request[o] && next_group[o] == next_group[p]
            && PORT_IW'(o) - rotate_q < my_turn) begin
          ahead++;
        end
      end
      pick[p]       = next_request[p] && ahead < READS_PER_GROUP;
      pick_phase[p] = 2'(ahead);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dequeue_q      <= '0;
      read_phase_q   <= '0;
      parity_ok_q    <= '0;
      parity_error_q <= 1'b0;
    end else begin
      for (int p = 0; p < N; p++) begin
        dequeue_q[p][0] <= phase_i == 2'd0 && pick[p] && !next_cls[p];
        dequeue_q[p][1] <= phase_i == 2'd0 && pick[p] && next_cls[p];
      end
      parity_error_q <= phase_i == 2'd0 && (pick & ~next_parity_ok) != '0;
      if (phase_i == 2'd0) begin
        read_phase_q <= pick_phase;
        parity_ok_q  <= next_parity_ok;
      end
    end
  end

  // A head whose address fails parity is dequeued without a descriptor, and the buffer freezes.
  always_comb begin
    for (int p = 0; p < N; p++) begin
      accept[p]  = dequeue_q[p] != '0;
      planned[p] = accept[p] && parity_ok_q[p];
    end
  end

  assign dequeue_o = dequeue_q;
  assign head_parity_error_o = parity_error_q;

  // ---------------------------------------------------------------- READ SCHEDULE
  // Read j of a group runs in the cycle j + 1 after the plan, so reads of one slot end before
  // the plan of the next slot is loaded.
  typedef struct packed {
    logic                  valid;
    logic [PORT_IW-1:0]    port;
    logic [ROW_ADDR_W-1:0] row;
  } schedule_t;

  schedule_t [G-1:0][READS_PER_GROUP-1:0] schedule_q;
  logic [1:0] schedule_index;

  assign schedule_index = phase_i - 2'd2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      schedule_q <= '0;
      rotate_q   <= '0;
    end else if (phase_i == 2'd1) begin
      schedule_q <= '0;
      for (int p = 0; p < N; p++) begin
        if (planned[p]) begin
          schedule_q[request_group[p]][read_phase_q[p]] <= '{
              valid: 1'b1,
              port: PORT_IW'(p),
              row: request_addr_q[p][ROW_ADDR_W-1:0]
          };
        end
      end
      rotate_q <= rotate_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------- DESCRIPTOR RAMS
  schedule_t [G-1:0] reading;
  schedule_t [G-1:0] back_q;
  logic [G-1:0][WORD_W-1:0] back_word;
  logic [G-1:0][FIELDS_W-1:0] back_fields;
  logic [G-1:0] back_double;

  for (genvar g = 0; g < G; g++) begin : g_group
    logic unused_single;

    assign reading[g] = schedule_q[g][schedule_index];

    rsf_ram_1r1w #(
        .WIDTH(WORD_W),
        .DEPTH(ROWS)
    ) u_words (
        .clk_i  (clk_i),
        .we_i   (store_q[g]),
        .waddr_i(store_row_q[g]),
        .wdata_i(store_word_q[g]),
        .re_i   (reading[g].valid),
        .raddr_i(reading[g].row),
        .rdata_o(back_word[g])
    );

    rsf_secded_dec #(
        .DATA_W(FIELDS_W)
    ) u_decode (
        .data_i  (back_word[g][FIELDS_W-1:0]),
        .check_i (back_word[g][FIELDS_W+:CHECK_W]),
        .data_o  (back_fields[g]),
        .single_o(unused_single),
        .double_o(back_double[g])
    );

    // The class of a row, read one cycle ahead of its read or release start
    rsf_ram_1r1w #(
        .WIDTH(1),
        .DEPTH(ROWS)
    ) u_class (
        .clk_i  (clk_i),
        .we_i   (write_start_i[g]),
        .waddr_i(write_row_i[g]),
        .wdata_i(write_cls_i[g]),
        .re_i   (next_read_i[g]),
        .raddr_i(next_row_i[g]),
        .rdata_o(start_cls_o[g])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      back_q <= '0;
    end else begin
      back_q <= reading;
    end
  end

  // ---------------------------------------------------------------- PORT FIFOS
  // Two descriptors per port, so one can be requested while the previous one waits to be taken.
  rsf_pkt_desc_t [N-1:0][FIFO_DEPTH-1:0] fifo_q;
  logic [N-1:0] arrive;
  rsf_pkt_desc_t [N-1:0] arriving;

  always_comb begin
    arrive   = '0;
    arriving = '0;
    for (int g = 0; g < G; g++) begin
      if (back_q[g].valid) begin
        arrive[back_q[g].port] = 1'b1;
        arriving[back_q[g].port] = '{
            addr: CELL_ADDR_W'({GROUP_IW'(g), back_q[g].row}),
            tag: back_fields[g][SEG_W+:SIDE_W],
            seg: rsf_seg_info_t'({47'b0, back_fields[g][SEG_W-1:0]}),
            error: back_double[g]
        };
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fifo_count_q <= '0;
      in_flight_q  <= '0;
      not_empty_q  <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        fifo_count_q[p] <= fifo_count_q[p] + FIFO_W'(arrive[p]) - FIFO_W'(taken[p]);
        in_flight_q[p]  <= in_flight_q[p] + FIFO_W'(planned[p]) - FIFO_W'(arrive[p]);
        not_empty_q[p]  <= arrive[p] || fifo_count_q[p] > FIFO_W'(taken[p]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < N; p++) begin
      if (taken[p]) fifo_q[p][0] <= fifo_q[p][1];
      if (arrive[p]) begin
        if (fifo_count_q[p] == FIFO_W'(0) || (fifo_count_q[p] == FIFO_W'(1) && taken[p])) begin
          fifo_q[p][0] <= arriving[p];
        end else begin
          fifo_q[p][1] <= arriving[p];
        end
      end
    end
  end

  for (genvar p = 0; p < N; p++) begin : g_port
    assign desc_valid_o[p] = not_empty_q[p];
    assign desc_o[p] = fifo_q[p][0];
  end

  // ---------------------------------------------------------------- HELD COPIES
  // A copy is held from its dequeue until its read or release is taken.
  logic [N-1:0][CELL_COUNT_W-1:0] held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        held_q[p] <= held_q[p] + CELL_COUNT_W'(planned[p]) - CELL_COUNT_W'(read_taken_i[p])
            - CELL_COUNT_W'(release_taken_i[p]);
      end
    end
  end

  // The total is registered, so held_o trails held_q by one cycle, in step with the registered
  // row counts it is added to.
  logic [CELL_COUNT_W+2:0] held_total;
  logic [CELL_COUNT_W+2:0] held_total_q;

  always_comb begin
    held_total = '0;
    for (int p = 0; p < N; p++) held_total += (CELL_COUNT_W + 3)'(held_q[p]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_total_q <= '0;
    end else begin
      held_total_q <= held_total;
    end
  end

  assign held_o = held_total_q;

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar p = 0; p < N; p++) begin : g_port_checks
    rsf_pkt_desc_t shown_q;
    logic waiting_q;

    always_ff @(posedge clk_i) begin
      shown_q   <= desc_o[p];
      waiting_q <= rst_ni && desc_valid_o[p] && !desc_ready_i[p];
    end

    a_fifo_bound :
    assert property (32'(fifo_count_q[p]) + 32'(in_flight_q[p]) <= FIFO_DEPTH);
    a_arrive_in_flight :
    assert property (arrive[p] |-> in_flight_q[p] != '0);
    a_held_before_return :
    assert property (32'(read_taken_i[p]) + 32'(release_taken_i[p]) <= 32'(held_q[p]));
    a_desc_stable :
    assert property (waiting_q |-> desc_valid_o[p] && desc_o[p] == shown_q);
    a_valid_flop :
    assert property (desc_valid_o[p] == (fifo_count_q[p] != '0));
  end

  a_accept_in_phase1 :
  assert property (accept != '0 |-> phase_i == 2'd1);

  // Reference pick in phase 1
  logic [N-1:0] reference_accept;
  logic [N-1:0][1:0] reference_phase;
  logic [N-1:0][NUM_CLASSES-1:0] reference_dequeue;
  logic reference_parity_error;

  always_comb begin
    reference_parity_error = 1'b0;
    for (int p = 0; p < N; p++) begin
      int unsigned ahead;
      logic [PORT_IW-1:0] my_turn;
      ahead   = 0;
      my_turn = PORT_IW'(p) - rotate_q;
      for (int o = 0; o < N; o++) begin
        if (request_q[o] && request_group[o] == request_group[p]
            && PORT_IW'(o) - rotate_q < my_turn) begin
          ahead++;
        end
      end
      reference_accept[p] = phase_i == 2'd1 && request_q[p] && ahead < READS_PER_GROUP;
      reference_phase[p] = 2'(ahead);
      reference_dequeue[p][0] = reference_accept[p] && !request_cls_q[p];
      reference_dequeue[p][1] = reference_accept[p] && request_cls_q[p];
      if (reference_accept[p] && !head_parity_ok_i[p][request_cls_q[p]]) begin
        reference_parity_error = 1'b1;
      end
    end
  end

  a_dequeue_ahead :
  assert property (dequeue_o == reference_dequeue);
  a_parity_error_ahead :
  assert property (head_parity_error_o == reference_parity_error);

  for (genvar p = 0; p < N; p++) begin : g_pick_checks
    a_read_phase_ahead :
    assert property (reference_accept[p] |-> read_phase_q[p] == reference_phase[p]);
    a_parity_kept :
    assert property (accept[p] |-> parity_ok_q[p] == head_parity_ok_i[p][request_cls_q[p]]);
  end

  // A port reads or releases only rows it was handed and still holds.
  logic [CFG.ob_cells-1:0] held_rows_q[N];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int p = 0; p < N; p++) held_rows_q[p] <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if (read_taken_i[p]) held_rows_q[p][read_addr_i[p]] <= 1'b0;
        if (release_taken_i[p]) held_rows_q[p][release_addr_i[p]] <= 1'b0;
        if (planned[p]) held_rows_q[p][request_addr_q[p]] <= 1'b1;
      end
    end
  end

  for (genvar p = 0; p < N; p++) begin : g_held_checks
    a_read_held_row :
    assert property (read_taken_i[p] |-> held_rows_q[p][read_addr_i[p]]);
    a_release_held_row :
    assert property (release_taken_i[p] |-> held_rows_q[p][release_addr_i[p]]);
    a_one_return :
    assert property (read_taken_i[p] && release_taken_i[p] |-> read_addr_i[p] != release_addr_i[p]);
    a_dequeue_not_held :
    assert property (planned[p] |-> !held_rows_q[p][request_addr_q[p]]);
  end
  // verilator lint_on SYNCASYNCNET
`else
  logic unused_checks;

  always_comb begin
    unused_checks = 1'b0;
    for (int p = 0; p < N; p++) unused_checks ^= ^{read_addr_i[p], release_addr_i[p]};
  end
`endif

endmodule
