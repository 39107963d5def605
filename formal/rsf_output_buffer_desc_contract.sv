// Hand-off contract of the descriptor block: a dequeued head is given to reassembly with its
// descriptor and held there until a read or release by address takes it back.
module rsf_output_buffer_desc_contract
  import rsf_pkg::*;
#(
    parameter  int unsigned N            = 4,
    parameter  int unsigned CELLS        = 32,
    localparam int unsigned ADDR_W       = $clog2(CELLS),
    localparam int unsigned CELL_COUNT_W = ADDR_W + 1
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic [   1:0]                                phase_i,
    input logic [   N-1:0][NUM_CLASSES-1:0]             head_ready_i,
    input logic [   N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] head_addr_i,
    input logic [   N-1:0][NUM_CLASSES-1:0]             head_parity_ok_i,
    input logic [   N-1:0][NUM_CLASSES-1:0]             dequeue_i,
    input logic                                         head_parity_error_i,
    input logic [   N-1:0]                              read_taken_i,
    input logic [   N-1:0]                              release_taken_i,
    input logic [ADDR_W-1:0]                            read_addr_i     [N],
    input logic [ADDR_W-1:0]                            release_addr_i  [N],
    input logic [CELL_COUNT_W+2:0]                      held_i
);

  // ---------------------------------------------------------------- OWNERSHIP
  logic [CELLS-1:0][N-1:0] given_q;
  logic [N-1:0][NUM_CLASSES-1:0] kept_q;
  logic [N-1:0][NUM_CLASSES-1:0][ADDR_W-1:0] kept_addr_q;
  logic [N-1:0][NUM_CLASSES-1:0] kept_parity_q;
  logic started_q;  // past the first cycle after reset
  logic stepping_q;  // phase steps by one from here on
  logic [1:0] phase_q;
  logic [CELL_COUNT_W+2:0] next_held_q;
  logic [CELL_COUNT_W+2:0] handed;
  logic [CELL_COUNT_W+2:0] taken;
  logic [CELL_COUNT_W+2:0] handed_q;
  logic [CELL_COUNT_W+2:0] taken_q;
  logic [31:0] owned_q;

  always_comb begin
    handed = '0;
    taken  = '0;
    for (int p = 0; p < N; p++) begin
      handed += (CELL_COUNT_W + 3)'((dequeue_i[p] & head_parity_ok_i[p]) != '0);
      taken  += (CELL_COUNT_W + 3)'(read_taken_i[p]) + (CELL_COUNT_W + 3)'(release_taken_i[p]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      given_q     <= '0;
      kept_q      <= '0;
      kept_addr_q <= '0;
      kept_parity_q <= '0;
      started_q   <= 1'b0;
      stepping_q  <= 1'b0;
      phase_q     <= '0;
      next_held_q <= '0;
      handed_q    <= '0;
      taken_q     <= '0;
      owned_q     <= '0;
    end else begin
      for (int p = 0; p < N; p++) begin
        if (read_taken_i[p]) given_q[read_addr_i[p]][p] <= 1'b0;
        if (release_taken_i[p]) given_q[release_addr_i[p]][p] <= 1'b0;
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (dequeue_i[p][c] && head_parity_ok_i[p][c]) given_q[head_addr_i[p][c]][p] <= 1'b1;
        end
      end
      kept_q      <= head_ready_i & ~dequeue_i;
      kept_addr_q <= head_addr_i;
      kept_parity_q <= head_parity_ok_i;
      started_q   <= 1'b1;
      stepping_q  <= started_q;
      phase_q     <= phase_i;
      next_held_q <= held_i + handed_q - taken_q;
      handed_q    <= handed;
      taken_q     <= taken;
      owned_q     <= $countones(given_q);
    end
  end

  // ---------------------------------------------------------------- TAKES
  // A head is picked with its verdict in phase 0 and dequeued in phase 1, so the phase must step
  // and a kept head keep its verdict. The phase may jump once after the first cycle, in which no
  // queue owns a copy.
  a_takes_phase :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !stepping_q || phase_i == phase_q + 2'd1);

  a_takes_first_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) started_q || head_ready_i == '0);

  for (genvar p = 0; p < N; p++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      a_takes_head_kept :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !kept_q[p][c] || head_ready_i[p][c] && head_addr_i[p][c] == kept_addr_q[p][c]);

      a_takes_kept_parity :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !kept_q[p][c] || head_parity_ok_i[p][c] == kept_parity_q[p][c]);

      a_takes_fresh_copy :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          !(dequeue_i[p][c] && head_parity_ok_i[p][c])
          || 32'(head_addr_i[p][c]) < CELLS && !given_q[head_addr_i[p][c]][p]);
    end

    // Reassembly reads or releases only copies it was given.
    a_takes_reassembly_read :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !read_taken_i[p] || 32'(read_addr_i[p]) < CELLS && given_q[read_addr_i[p]][p]);

    a_takes_reassembly_release :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !release_taken_i[p] || 32'(release_addr_i[p]) < CELLS && given_q[release_addr_i[p]][p]
        && !(read_taken_i[p] && read_addr_i[p] == release_addr_i[p]));
  end

  // ---------------------------------------------------------------- GIVES
  a_gives_parity_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      head_parity_error_i == ((dequeue_i & ~head_parity_ok_i) != '0));

  // The held count leaves a register, so it counts the copies of the cycle before.
  a_gives_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      held_i == (started_q ? next_held_q : '0));

  a_gives_held_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(held_i) == owned_q);

  for (genvar p = 0; p < N; p++) begin : g_port_gives
    a_gives_dequeue_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        (dequeue_i[p] & ~head_ready_i[p]) == '0 && !(dequeue_i[p][0] && dequeue_i[p][1]));
  end

endmodule

bind rsf_output_buffer_desc rsf_output_buffer_desc_contract #(
    .N    (N),
    .CELLS(CFG.ob_cells)
) u_desc_contract (
    .clk_i              (clk_i),
    .rst_ni             (rst_ni),
    .phase_i            (phase_i),
    .head_ready_i       (head_ready_i),
    .head_addr_i        (head_addr_i),
    .head_parity_ok_i   (head_parity_ok_i),
    .dequeue_i          (dequeue_o),
    .head_parity_error_i(head_parity_error_o),
    .read_taken_i       (read_taken_i),
    .release_taken_i    (release_taken_i),
    .read_addr_i        (read_addr_i),
    .release_addr_i     (release_addr_i),
    .held_i             (held_o)
);
