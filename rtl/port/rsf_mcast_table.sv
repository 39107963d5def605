// Multicast group table of one input module, two copies for two lookups a cycle.
module rsf_mcast_table
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     lookup_valid_i[CFG.ports_per_module],
    input  logic     [  GROUP_W-1:0] lookup_group_i[CFG.ports_per_module],
    output logic     [MAX_PORTS-1:0] lookup_map_o  [CFG.ports_per_module],
    input  reg_req_t                 reg_req_i,
    output reg_rsp_t                 reg_rsp_o
);

  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned COPIES = 2;
  localparam int unsigned HALVES = 2;
  localparam int unsigned WORD_W = MAX_PORTS / HALVES;

  // ---------------------------------------------------------------- LOOKUP SELECT
  // Port l reads copy l mod 2. The ports sharing a copy take turns by slot phase, so at most one
  // of them asks in any cycle.
  logic copy_lookup[COPIES];
  logic [GROUP_W-1:0] copy_lookup_group[COPIES];

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      copy_lookup[c] = 1'b0;
      copy_lookup_group[c] = '0;
    end
    for (int l = 0; l < N; l++) begin
      copy_lookup[l%COPIES] |= lookup_valid_i[l];
      copy_lookup_group[l%COPIES] |= lookup_valid_i[l] ? lookup_group_i[l] : '0;
    end
  end

  // ---------------------------------------------------------------- REGISTER ACCESS
  logic sweep_q;  // clearing the table after reset
  logic [GROUP_W-1:0] sweep_group_q;
  logic reg_hit;
  logic reg_read;
  logic read_copy;
  logic read_blocked;
  logic [GROUP_W-1:0] reg_group;
  logic reg_half;

  assign reg_group = reg_req_i.addr[12:3];
  assign reg_half = reg_req_i.addr[2];
  assign reg_hit = (reg_req_i.addr[15:13] == '0) && (reg_req_i.addr[1:0] == '0);
  assign reg_read = reg_req_i.valid && !reg_req_i.write && reg_hit && !sweep_q;

  // A read takes a copy that has no lookup in its cycle. With lookups on both copies it fails.
  assign read_copy = copy_lookup[0];
  assign read_blocked = copy_lookup[0] && copy_lookup[1];

  // Register writes are posted one cycle, and a lookup of the written group in the cycle of the
  // RAM write is served from the write register, because the RAM macro does not define
  // read-during-write.
  logic write_q;
  logic [GROUP_W-1:0] write_group_q;
  logic write_half_q;
  logic [WORD_W-1:0] write_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
      write_group_q <= '0;
      write_half_q <= 1'b0;
      write_data_q <= '0;
      sweep_q <= 1'b1;
      sweep_group_q <= '0;
    end else begin
      write_q <= reg_req_i.valid && reg_req_i.write && reg_hit && !sweep_q;
      write_group_q <= reg_group;
      write_half_q <= reg_half;
      write_data_q <= reg_req_i.wdata;
      if (sweep_q) begin
        sweep_group_q <= sweep_group_q + 1'b1;
        sweep_q <= sweep_group_q != GROUP_W'(MCAST_GROUPS - 1);
      end
    end
  end

  // ---------------------------------------------------------------- TABLE COPIES
  logic read_enable[COPIES];
  logic [GROUP_W-1:0] read_group[COPIES];
  logic [WORD_W-1:0] read_data[COPIES][HALVES];
  logic forward_q[COPIES][HALVES];
  logic sweep_read_q[COPIES];
  logic [WORD_W-1:0] forward_data_q;
  logic ram_write[HALVES];
  logic [GROUP_W-1:0] ram_group;
  logic [WORD_W-1:0] ram_data;

  assign ram_group = sweep_q ? sweep_group_q : write_group_q;
  assign ram_data  = sweep_q ? '0 : write_data_q;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    assign read_enable[c] = copy_lookup[c] || (reg_read && !read_blocked && (read_copy == c));
    assign read_group[c]  = copy_lookup[c] ? copy_lookup_group[c] : reg_group;

    for (genvar h = 0; h < HALVES; h++) begin : g_half
      if (c == 0) begin : g_write
        assign ram_write[h] = sweep_q || (write_q && (write_half_q == h));
      end

      rsf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(MCAST_GROUPS)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (ram_write[h]),
          .waddr_i(ram_group),
          .wdata_i(ram_data),
          .re_i   (read_enable[c]),
          .raddr_i(read_group[c]),
          .rdata_o(read_data[c][h])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          forward_q[c][h] <= 1'b0;
        end else begin
          forward_q[c][h] <= ram_write[h] && !sweep_q && (ram_group == read_group[c]);
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        sweep_read_q[c] <= 1'b1;
      end else begin
        sweep_read_q[c] <= sweep_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    forward_data_q <= write_data_q;
  end

  // ---------------------------------------------------------------- READ DATA
  logic [MAX_PORTS-1:0] copy_map[COPIES];

  always_comb begin
    for (int c = 0; c < COPIES; c++) begin
      for (int h = 0; h < HALVES; h++) begin
        copy_map[c][h*WORD_W+:WORD_W] = sweep_read_q[c] ? '0 :
            forward_q[c][h] ? forward_data_q : read_data[c][h];
      end
    end
    for (int l = 0; l < N; l++) begin
      lookup_map_o[l] = copy_map[l%COPIES];
    end
  end

  logic response_ready_q;
  logic response_error_q;
  logic response_read_q;
  logic response_copy_q;
  logic response_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_read_q  <= 1'b0;
      response_copy_q  <= 1'b0;
      response_half_q  <= 1'b0;
      response_ready_q <= 1'b0;
      response_error_q <= 1'b0;
    end else begin
      response_read_q <= reg_read && !read_blocked;
      response_copy_q <= read_copy;
      response_half_q <= reg_half;
      response_ready_q <= reg_req_i.valid;
      response_error_q <= reg_req_i.valid && (!reg_hit || sweep_q || (!reg_req_i.write
          && read_blocked));
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ready = response_ready_q;
    reg_rsp_o.error = response_error_q;
    if (response_read_q) begin
      reg_rsp_o.rdata = copy_map[response_copy_q][response_half_q*WORD_W+:WORD_W];
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // verilator lint_off SYNCASYNCNET
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  for (genvar c = 0; c < COPIES; c++) begin : g_copy_check
    logic [N-1:0] copy_requests;
    always_comb begin
      copy_requests = '0;
      for (int l = c; l < N; l += COPIES) begin
        copy_requests[l] = lookup_valid_i[l];
      end
    end
    a_one_lookup_per_copy :
    assert property ($onehot0(copy_requests));
  end
  a_sweep_once :
  assert property (!sweep_q |=> !sweep_q);
  a_sweep_covers_table :
  assert property ($fell(sweep_q) |-> $past(sweep_group_q) == GROUP_W'(MCAST_GROUPS - 1));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
