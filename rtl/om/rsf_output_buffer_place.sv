// Write placement of one slot's arrivals on the group starts that reads left free.
module rsf_output_buffer_place
  import rsf_pkg::*;
#(
    parameter  rsf_cfg_t    CFG    = RSF_CFG_FULL,
    localparam int unsigned L      = CFG.modules + CFG.cms,
    localparam int unsigned G      = CFG.ports_per_module,
    localparam int unsigned ROWS   = CFG.ob_cells / G,
    localparam int unsigned FREE_W = $clog2(ROWS + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [1:0] phase_i,
    input logic enable_i,
    input logic [L-1:0] present_i,
    input logic [G-1:0][SLOT_CYCLES-1:0] read_busy_i,  // [group][phase]
    input logic [G-1:0][FREE_W-1:0] free_i,  // rows each group can give
    output logic [SLOT_CYCLES-1:0][G-1:0] write_o,  // [phase][group]
    output logic [SLOT_CYCLES-1:0][G-1:0][LINK_W-1:0] write_link_o,
    output logic [L-1:0] placed_o
);

  localparam int unsigned STARTS = G * SLOT_CYCLES;
  localparam int unsigned RANK_W = $clog2(STARTS + 1);
  localparam int unsigned VALUE_W = FREE_W + 1;

  // A candidate (g, j) is the j-th write into group g, worth the free rows left before it.
  // Taking the best candidates one by one is the greedy rule "group with the most free rows
  // among those with a free start", so the chosen set is every candidate ranked below the
  // number of arrivals. Ties go to the lower group.

  // ---------------------------------------------------------------- STAGE 1, PHASE 1
  // Pairwise order of candidates, from the free counts alone.
  logic [STARTS-1:0][STARTS-1:0] ahead_q;  // [candidate][candidate ahead of it]
  logic [G-1:0][FREE_W-1:0] free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
      free_q  <= '0;
    end else if (phase_i == 2'd1) begin
      free_q <= free_i;
      for (int g = 0; g < G; g++) begin
        for (int j = 0; j < SLOT_CYCLES; j++) begin
          for (int h = 0; h < G; h++) begin
            for (int k = 0; k < SLOT_CYCLES; k++) begin
              logic signed [VALUE_W:0] mine;
              logic signed [VALUE_W:0] other;
              mine  = $signed({2'b0, free_i[g]}) - (VALUE_W + 1)'(j);
              other = $signed({2'b0, free_i[h]}) - (VALUE_W + 1)'(k);
              ahead_q[g*SLOT_CYCLES+j][h*SLOT_CYCLES+k] <= other > mine
                  || (other == mine && (h < g || (h == g && k < j)));
            end
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------- STAGE 2, PHASE 2
  logic [STARTS-1:0] candidate;
  logic [G-1:0][2:0] group_writes_d;
  logic [G-1:0][2:0] group_writes_q;
  logic [RANK_W-1:0] arrivals;

  assign arrivals = RANK_W'($countones(present_i));

  always_comb begin
    for (int g = 0; g < G; g++) begin
      int unsigned free_starts;
      free_starts = SLOT_CYCLES - $countones(read_busy_i[g]);
      for (int j = 0; j < SLOT_CYCLES; j++) begin
        candidate[g*SLOT_CYCLES+j] = j < free_starts && 32'(free_q[g]) > j;
      end
    end
    for (int g = 0; g < G; g++) begin
      group_writes_d[g] = '0;
      for (int j = 0; j < SLOT_CYCLES; j++) begin
        logic [RANK_W-1:0] rank;
        rank = RANK_W'($countones(candidate & ahead_q[g*SLOT_CYCLES+j]));
        if (candidate[g*SLOT_CYCLES+j] && rank < arrivals && enable_i) begin
          group_writes_d[g] = group_writes_d[g] + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_writes_q <= '0;
    end else if (phase_i == 2'd2) begin
      group_writes_q <= group_writes_d;
    end
  end

  // ---------------------------------------------------------------- STAGE 3, PHASE 3
  // Writes take the first free phases of their group, and arrivals are handed out in link order
  // to the starts in time order, so every queue is appended in link order.
  logic [SLOT_CYCLES-1:0][G-1:0] write_d;
  logic [SLOT_CYCLES-1:0][G-1:0][LINK_W-1:0] link_d;
  logic [L-1:0] placed_d;

  always_comb begin
    logic [G-1:0][2:0] used;
    logic [RANK_W-1:0] order;
    logic [L-1:0][RANK_W-1:0] arrival_index;
    logic [RANK_W-1:0] running;
    logic [LINK_W-1:0] arrival_link[2**RANK_W];  // link of the n-th arrival
    used = '0;
    for (int p = 0; p < SLOT_CYCLES; p++) begin
      for (int g = 0; g < G; g++) begin
        write_d[p][g] = !read_busy_i[g][p] && used[g] < group_writes_q[g];
        if (write_d[p][g]) used[g] = used[g] + 3'd1;
      end
    end
    running = '0;
    for (int n = 0; n < 2 ** RANK_W; n++) arrival_link[n] = '0;
    for (int l = 0; l < L; l++) begin
      arrival_index[l] = running;
      if (present_i[l]) begin
        arrival_link[running] = LINK_W'(l);
        running = running + 1'b1;
      end
    end
    order  = '0;
    link_d = '0;
    for (int p = 0; p < SLOT_CYCLES; p++) begin
      for (int g = 0; g < G; g++) begin
        if (write_d[p][g]) begin
          link_d[p][g] = arrival_link[order];
          order = order + 1'b1;
        end
      end
    end
    for (int l = 0; l < L; l++) begin
      placed_d[l] = present_i[l] && arrival_index[l] < order;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_o      <= '0;
      write_link_o <= '0;
      placed_o     <= '0;
    end else if (phase_i == 2'd3) begin
      write_o      <= write_d;
      write_link_o <= link_d;
      placed_o     <= placed_d;
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar p = 0; p < SLOT_CYCLES; p++) begin : g_phase
    a_no_write_on_read :
    assert property (phase_i == 2'd0 |-> (write_o[p] & read_busy_of_phase(2'(p))) == '0);
  end

  function automatic logic [G-1:0] read_busy_of_phase(logic [1:0] p);
    logic [G-1:0] busy;
    for (int g = 0; g < G; g++) busy[g] = read_busy_i[g][p];
    return busy;
  endfunction

  a_writes_fit_arrivals :
  assert property (phase_i == 2'd0 |-> $countones(write_o) == $countones(placed_o));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
