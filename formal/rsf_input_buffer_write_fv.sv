// Proof harness for input-buffer write placement with its free-row lists, driven by free inputs.
module rsf_input_buffer_write_fv
  import rsf_pkg::*;
  import rsf_im_pkg::*;
#(
    parameter  int unsigned PORTS  = 2,
    parameter  int unsigned CELLS  = 8,
    localparam int unsigned ROWS   = CELLS / PORTS,
    localparam int unsigned ROW_AW = $clog2(ROWS),
    localparam int unsigned FREE_W = $clog2(ROWS + 1)
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic           [          1:0]             phase_i,
    input logic                                       decide_i,
    input logic           [    PORTS-1:0]             cell_valid_i,
    input rsf_cell_meta_t [    PORTS-1:0]             meta_i,
    input logic           [IM_QUEUES-1:0]             tail_open_i,
    input logic           [IM_QUEUES-1:0]             tail_open_next_i,
    input logic           [    PORTS-1:0]             hold_room_i,
    input logic           [    PORTS-1:0]             read_busy_i,
    input logic           [    PORTS-1:0]             free_push_i,
    input logic           [    PORTS-1:0][ROW_AW-1:0] free_row_i
);

  localparam rsf_cfg_t CFG = '{
      modules: 4,
      ports_per_module: PORTS,
      cms: 3,
      ib_cells: CELLS,
      ob_cells: 8 * PORTS
  };

  // ---------------------------------------------------------------- RESET
  logic started_q = 1'b0;
  logic stepping_q;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  always_comb if (!started_q) assume (!rst_ni);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) stepping_q <= 1'b0;
    else stepping_q <= 1'b1;
  end

  // ---------------------------------------------------------------- UNIT
  logic [PORTS-1:0] cell_ready;
  logic [PORTS-1:0] start_valid;
  logic [PORTS-1:0][LPORT_W-1:0] start_port;
  logic [PORTS-1:0][ROW_AW-1:0] start_row;
  logic [PORTS-1:0][FREE_W-1:0] open_rows;
  logic [PORTS-1:0][FREE_W-1:0] free_rows;
  logic [WRITES_PER_CYCLE-1:0] enq_valid;
  logic [WRITES_PER_CYCLE-1:0][QUEUE_W-1:0] enq_queue;
  rsf_queue_entry_t [WRITES_PER_CYCLE-1:0] enq_entry;
  logic [$clog2(WRITES_PER_CYCLE+1)-1:0] written;
  logic [PORTS-1:0] drop;
  logic parity_error;

  rsf_input_buffer_write #(
      .CFG(CFG)
  ) u_dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .phase_i         (phase_i),
      .decide_i        (decide_i),
      .cell_valid_i    (cell_valid_i),
      .cell_meta_i     (meta_i),
      .cell_ready_o    (cell_ready),
      .tail_open_i     (tail_open_i),
      .tail_open_next_i(tail_open_next_i),
      .hold_room_i     (hold_room_i),
      .read_busy_i     (read_busy_i),
      .free_push_i     (free_push_i),
      .free_row_i      (free_row_i),
      .start_valid_o   (start_valid),
      .start_port_o    (start_port),
      .start_row_o     (start_row),
      .open_rows_o     (open_rows),
      .free_rows_o     (free_rows),
      .enq_valid_o     (enq_valid),
      .enq_queue_o     (enq_queue),
      .enq_entry_o     (enq_entry),
      .written_o       (written),
      .drop_o          (drop),
      .parity_error_o  (parity_error)
  );

  // ---------------------------------------------------------------- FREE LISTS
  // Every row is exactly one of: with the user, in the FIFO once, or not yet handed out by the
  // counter. These name the FIFO words, so they live here rather than in the contract.
  for (genvar g = 0; g < PORTS; g++) begin : g_group
    logic [ROWS-1:0] held;
    logic [FREE_W-1:0] init_row;
    logic [FREE_W-1:0] count;
    logic [ROW_AW-1:0] read_index;
    logic [ROW_AW-1:0] write_index;
    logic [ROWS-1:0][ROW_AW:0] word;
    logic [ROWS-1:0][FREE_W-1:0] copies;
    logic [ROWS-1:0] row_ok;
    logic words_ok;

    assign held        = u_dut.u_write_contract.held_q[g];
    assign init_row    = u_dut.init_row_q[g];
    assign count       = u_dut.g_free[g].u_free_rows.count_q;
    assign read_index  = u_dut.g_free[g].u_free_rows.read_index_q;
    assign write_index = u_dut.g_free[g].u_free_rows.write_index_q;

    for (genvar i = 0; i < ROWS; i++) begin : g_word
      assign word[i] = u_dut.g_free[g].u_free_rows.storage_q[i];
    end

    always_comb begin
      copies   = '0;
      words_ok = 1'b1;
      for (int i = 0; i < ROWS; i++) begin
        logic [ROW_AW-1:0] index;
        index = ROW_AW'(32'(read_index) + i);
        if (i < 32'(count)) begin
          for (int r = 0; r < ROWS; r++) begin
            if (32'(word[index][ROW_AW-1:0]) == r) copies[r] = copies[r] + 1'b1;
          end
          if (^word[index] != 1'b0 || 32'(word[index][ROW_AW-1:0]) >= 32'(init_row)) begin
            words_ok = 1'b0;
          end
        end
      end
      for (int r = 0; r < ROWS; r++) begin
        row_ok[r] = held[r] ? copies[r] == '0 && r < 32'(init_row)
            : (r < 32'(init_row) ? copies[r] == FREE_W'(1) : copies[r] == '0);
      end
    end

    a_rows_one_place :
    assert property (@(posedge clk_i) disable iff (!rst_ni) row_ok == '1 && words_ok);

    a_fifo_state :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(init_row) <= ROWS && 32'(count) <= ROWS
        && write_index == ROW_AW'(32'(read_index) + 32'(count))
        && u_dut.g_free[g].u_free_rows.pop_valid_q == (count != '0)
        && (!stepping_q || u_dut.g_free[g].u_free_rows.push_ready_q == (32'(count) != ROWS)));

    a_unclaimed_rows :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        32'(u_dut.free_rows_q[g]) + 32'(u_dut.start_valid_q[g]) == 32'(free_rows[g]));
  end

  // A group starts at most one write, and its entry is linked from exactly one slot.
  for (genvar g = 0; g < PORTS; g++) begin : g_link
    logic [WRITES_PER_CYCLE-1:0] linked;

    for (genvar s = 0; s < WRITES_PER_CYCLE; s++) begin : g_slot
      assign linked[s] = u_dut.link_valid_q[s] && 32'(u_dut.link_group_q[s]) == g;
    end

    a_start_linked :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        linked
    ) == 32'(u_dut.start_valid_q[g]));
  end

endmodule
