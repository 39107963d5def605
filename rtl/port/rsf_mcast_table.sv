// Multicast group table of one input module: two lookup copies and one register copy.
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
  logic request;

  assign reg_hit = (reg_req_i.addr[15:13] == '0) && (reg_req_i.addr[1:0] == '0);
  assign request = reg_req_i.valid && reg_hit;

  // An access that arrives during the clear is held here and done in the first cycle after it.
  logic pending_q;
  logic pending_write_q;
  logic [GROUP_W-1:0] pending_group_q;
  logic pending_half_q;
  logic [WORD_W-1:0] pending_data_q;

  logic access;
  logic access_write;
  logic [GROUP_W-1:0] access_group;
  logic access_half;
  logic [WORD_W-1:0] access_data;

  assign access = !sweep_q && (pending_q || request);
  assign access_write = pending_q ? pending_write_q : reg_req_i.write;
  assign access_group = pending_q ? pending_group_q : reg_req_i.addr[12:3];
  assign access_half = pending_q ? pending_half_q : reg_req_i.addr[2];
  assign access_data = pending_q ? pending_data_q : reg_req_i.wdata;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
      pending_write_q <= 1'b0;
      pending_group_q <= '0;
      pending_half_q <= 1'b0;
      pending_data_q <= '0;
    end else begin
      if (access) begin
        pending_q <= 1'b0;
      end else if (request) begin
        pending_q <= 1'b1;
        pending_write_q <= reg_req_i.write;
        pending_group_q <= reg_req_i.addr[12:3];
        pending_half_q <= reg_req_i.addr[2];
        pending_data_q <= reg_req_i.wdata;
      end
    end
  end

  // Writes to the lookup copies are posted one cycle, and a lookup of the written group in the
  // cycle of the RAM write is served from the write register, because the RAM macro does not
  // define read-during-write.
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
      write_q <= access && access_write;
      write_group_q <= access_group;
      write_half_q <= access_half;
      write_data_q <= access_data;
      if (sweep_q) begin
        sweep_group_q <= sweep_group_q + 1'b1;
        sweep_q <= sweep_group_q != GROUP_W'(MCAST_GROUPS - 1);
      end
    end
  end

  // ---------------------------------------------------------------- LOOKUP COPIES
  logic [WORD_W-1:0] read_data[COPIES][HALVES];
  logic forward_q[COPIES][HALVES];
  logic port_sweep_q[N];  // sweep_q of the previous cycle, one per port
  logic [WORD_W-1:0] forward_data_q;
  logic ram_write[HALVES];
  logic [GROUP_W-1:0] ram_group;
  logic [WORD_W-1:0] ram_data;

  assign ram_group = sweep_q ? sweep_group_q : write_group_q;
  assign ram_data  = sweep_q ? '0 : write_data_q;

  for (genvar h = 0; h < HALVES; h++) begin : g_write
    assign ram_write[h] = sweep_q || (write_q && (write_half_q == h));
  end

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    for (genvar h = 0; h < HALVES; h++) begin : g_half
      rsf_ram_1r1w #(
          .WIDTH(WORD_W),
          .DEPTH(MCAST_GROUPS)
      ) u_ram (
          .clk_i  (clk_i),
          .we_i   (ram_write[h]),
          .waddr_i(ram_group),
          .wdata_i(ram_data),
          .re_i   (copy_lookup[c]),
          .raddr_i(copy_lookup_group[c]),
          .rdata_o(read_data[c][h])
      );

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          forward_q[c][h] <= 1'b0;
        end else begin
          forward_q[c][h] <= ram_write[h] && !sweep_q && (ram_group == copy_lookup_group[c]);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    forward_data_q <= write_data_q;
  end

  // Every port clears its map with a flop of its own, so the read data drives separate gates
  // instead of a buffer tree. A flop holds itself low once cleared, which stops synthesis from
  // merging them, and matches sweep_q of the previous cycle because the sweep runs only once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int l = 0; l < N; l++) begin
        port_sweep_q[l] <= 1'b1;
      end
    end else begin
      for (int l = 0; l < N; l++) begin
        port_sweep_q[l] <= sweep_q && port_sweep_q[l];
      end
    end
  end

  always_comb begin
    for (int l = 0; l < N; l++) begin
      for (int h = 0; h < HALVES; h++) begin
        lookup_map_o[l][h*WORD_W+:WORD_W] = port_sweep_q[l] ? '0 :
            forward_q[l%COPIES][h] ? forward_data_q : read_data[l%COPIES][h];
      end
    end
  end

  // ---------------------------------------------------------------- REGISTER COPY
  // Software reads are served by a third copy that lookups never use, so a read never waits for
  // the lookup ports. It is written in the cycle of the access, together with the posted write of
  // the lookup copies.
  logic [WORD_W-1:0] register_data[HALVES];

  for (genvar h = 0; h < HALVES; h++) begin : g_register_copy
    rsf_ram_sp #(
        .WIDTH(WORD_W),
        .DEPTH(MCAST_GROUPS)
    ) u_ram (
        .clk_i  (clk_i),
        .req_i  (sweep_q || (access && (access_half == h))),
        .we_i   (sweep_q || access_write),
        .addr_i (sweep_q ? sweep_group_q : access_group),
        .wdata_i(sweep_q ? '0 : access_data),
        .rdata_o(register_data[h])
    );
  end

  // ---------------------------------------------------------------- RESPONSE
  logic response_ready_q;
  logic response_error_q;
  logic response_read_q;
  logic response_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_ready_q <= 1'b0;
      response_error_q <= 1'b0;
      response_read_q  <= 1'b0;
      response_half_q  <= 1'b0;
    end else begin
      response_ready_q <= access || (reg_req_i.valid && !reg_hit);
      response_error_q <= reg_req_i.valid && !reg_hit;
      response_read_q  <= access && !access_write;
      response_half_q  <= access_half;
    end
  end

  always_comb begin
    reg_rsp_o = '0;
    reg_rsp_o.ready = response_ready_q;
    reg_rsp_o.error = response_error_q;
    if (response_read_q) begin
      reg_rsp_o.rdata = register_data[response_half_q];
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
  a_one_access :
  assert property (!(pending_q && reg_req_i.valid));
  a_held_only_in_sweep :
  assert property (pending_q |-> $past(sweep_q));
  a_sweep_once :
  assert property (!sweep_q |=> !sweep_q);
  for (genvar l = 0; l < N; l++) begin : g_port_sweep_check
    a_port_sweep :
    assert property (port_sweep_q[l] == $past(sweep_q));
  end
  a_sweep_covers_table :
  assert property ($fell(sweep_q) |-> $past(sweep_group_q) == GROUP_W'(MCAST_GROUPS - 1));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
