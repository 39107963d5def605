// Error injector: picks the injection slots and the one link, setup, message or RAM they hit.
module rsf_fault_inject
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type msg_inject_t = rsf_msg_inject_t,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned K = CFG.modules,
    localparam int unsigned C = CFG.cms
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic            [      1:0] phase_i,
    // Link hits, valid in the cycle the XOR applies
    output logic                        link_hit_o,
    output logic            [      1:0] link_kind_o,      // 0 direct, 1 IM to CM, 2 CM to OM
    output logic            [MOD_W-1:0] link_a_o,
    output logic            [MOD_W-1:0] link_b_o,
    output logic            [      1:0] link_bit_o,
    output logic                        setup_hit_o,
    output logic            [MOD_W-1:0] setup_im_o,
    output logic            [ CM_W-1:0] setup_cm_o,
    output logic            [    C-1:0] cm_fail_o,
    output logic            [    C-1:0] cm_silent_o,
    // Control network and buffer RAMs
    output msg_inject_t                 msg_inject_o,
    output rsf_ram_inject_t             im_ram_o    [K],
    output rsf_ram_inject_t             om_ram_o    [K],
    input  reg_req_t                    reg_req_i,
    output reg_rsp_t                    reg_rsp_o
);

  // ---------------------------------------------------------------- TARGET FORMAT
  localparam logic [3:0] KIND_DIRECT = 4'd1;
  localparam logic [3:0] KIND_CM_IN = 4'd2;
  localparam logic [3:0] KIND_CM_OUT = 4'd3;
  localparam logic [3:0] KIND_SETUP = 4'd4;
  localparam logic [3:0] KIND_REQ = 4'd5;
  localparam logic [3:0] KIND_XOFF = 4'd9;
  localparam logic [3:0] KIND_IM_RAM = 4'd10;
  localparam logic [3:0] KIND_OM_RAM = 4'd11;

  localparam logic [2:0] RAM_ROW_SINGLE = 3'd0;
  localparam logic [2:0] RAM_ROW_DOUBLE = 3'd1;
  localparam logic [2:0] RAM_POINTER = 3'd2;

  // INJ_TARGET as software writes it
  typedef struct packed {
    logic [1:0]       bit_select;
    logic [1:0]       spare_phase;
    logic [1:0]       phase;
    logic [2:0]       spare_lane;
    logic             lane;
    logic             spare_b;
    logic [MOD_W-1:0] b;
    logic             spare_a;
    logic [MOD_W-1:0] a;
    logic [3:0]       kind;
  } target_t;

  localparam int unsigned TARGET_W = $bits(target_t);
  localparam logic [TARGET_W-1:0] TARGET_BITS = 22'h33_177F;

  localparam logic [15:0] REG_TARGET = 16'h000;
  localparam logic [15:0] REG_INTERVAL = 16'h004;
  localparam logic [15:0] REG_COUNT = 16'h008;
  localparam logic [15:0] REG_DONE = 16'h00C;
  localparam logic [15:0] REG_CM_FAIL = 16'h010;
  localparam logic [15:0] REG_CM_SILENT = 16'h014;

  localparam int unsigned INJECT_COUNT_W = 16;
  localparam logic [2:0] MSG_COUNT_ONE = 3'd1;

  function automatic target_t target_of(logic [TARGET_W-1:0] value);
    return target_t'(value & TARGET_BITS);
  endfunction

  // ---------------------------------------------------------------- REGISTER WRITES
  logic reg_write;
  logic [15:0] reg_addr;
  logic [31:0] reg_wdata;
  logic write_target;
  logic write_count;

  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign reg_addr = reg_req_i.addr;
  assign reg_wdata = reg_req_i.wdata;
  assign write_target = reg_write && reg_addr == REG_TARGET;
  assign write_count = reg_write && reg_addr == REG_COUNT;

  target_t target_q;
  logic [INJECT_COUNT_W-1:0] interval_q;
  logic [C-1:0] cm_fail_q;
  logic [C-1:0] cm_silent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q <= '0;
      interval_q <= INJECT_COUNT_W'(1);
      cm_fail_q <= '0;
      cm_silent_q <= '0;
    end else if (reg_write) begin
      unique case (reg_addr)
        REG_TARGET: target_q <= target_of(reg_wdata[TARGET_W-1:0]);
        REG_INTERVAL: interval_q <= reg_wdata[INJECT_COUNT_W-1:0];
        REG_CM_FAIL: cm_fail_q <= reg_wdata[C-1:0];
        REG_CM_SILENT: cm_silent_q <= reg_wdata[C-1:0];
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------- INJECTION SLOTS
  // The choice for the next slot is made in phase 3. A write in that same cycle is taken into
  // the choice, so the first injection slot is the first one to start after the write.
  logic [INJECT_COUNT_W-1:0] count_q;
  logic repeat_q;
  logic [INJECT_COUNT_W-1:0] gap_q;  // slots still to skip before the next injection slot
  logic fire_q;  // the current slot is an injection slot
  target_t slot_target_q;

  logic [INJECT_COUNT_W-1:0] count_now;
  logic repeat_now;
  logic [INJECT_COUNT_W-1:0] gap_now;
  target_t target_now;
  logic fire_next;
  logic slot_end;

  assign slot_end   = phase_i == 2'd3;
  assign count_now  = write_count ? reg_wdata[INJECT_COUNT_W-1:0] : count_q;
  assign repeat_now = write_count ? reg_wdata[31] : repeat_q;
  assign gap_now    = write_count ? '0 : gap_q;
  assign target_now = write_target ? target_of(reg_wdata[TARGET_W-1:0]) : target_q;
  assign fire_next  = (repeat_now || count_now != '0) && gap_now == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      repeat_q <= 1'b0;
      gap_q <= '0;
      fire_q <= 1'b0;
      slot_target_q <= '0;
    end else if (slot_end) begin
      fire_q   <= fire_next;
      repeat_q <= repeat_now;
      if (fire_next) begin
        slot_target_q <= target_now;
        count_q <= repeat_now ? count_now : count_now - 1'b1;
        gap_q <= (interval_q > INJECT_COUNT_W'(1)) ? interval_q - 1'b1 : '0;
      end else begin
        count_q <= count_now;
        gap_q   <= (gap_now != '0) ? gap_now - 1'b1 : '0;
      end
    end else if (write_count) begin
      count_q  <= count_now;
      repeat_q <= repeat_now;
      gap_q    <= gap_now;
    end
  end

  // ---------------------------------------------------------------- HITS
  // The hits are registered because the link XOR leaves them little of the cycle. Each flop is
  // loaded with the value its hit must show in the following cycle, which sees the next phase
  // and, after phase 3, the fire bit and target chosen for the next slot.
  function automatic logic kind_link_of(logic [3:0] kind);
    return kind == KIND_DIRECT || kind == KIND_CM_IN || kind == KIND_CM_OUT;
  endfunction

  function automatic logic kind_msg_of(logic [3:0] kind);
    return kind >= KIND_REQ && kind <= KIND_XOFF;
  endfunction

  function automatic logic [1:0] link_kind_of(logic [3:0] kind);
    return 2'(kind - KIND_DIRECT);
  endfunction

  function automatic logic [2:0] msg_kind_of(logic [3:0] kind);
    return 3'(kind - KIND_REQ + 4'd1);
  endfunction

  function automatic rsf_ram_inject_t ram_request_of(logic hit, logic [MOD_W-1:0] select);
    rsf_ram_inject_t request;
    request = '0;
    request.row_single = hit && select == RAM_ROW_SINGLE;
    request.row_double = hit && select == RAM_ROW_DOUBLE;
    request.pointer = hit && select == RAM_POINTER;
    return request;
  endfunction

  logic [1:0] phase_d;
  logic fire_d;
  // verilator lint_off UNUSEDSIGNAL
  target_t slot_target_d;  // the kind, phase and indices feed the hits
  // verilator lint_on UNUSEDSIGNAL
  logic ram_pulse_d;

  assign phase_d = phase_i + 2'd1;
  assign fire_d = slot_end ? fire_next : fire_q;
  assign slot_target_d = (slot_end && fire_next) ? target_now : slot_target_q;
  assign ram_pulse_d = fire_d && phase_d == 2'd0;

  logic msg_load_q;
  logic [2:0] msg_kind_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_hit_o  <= 1'b0;
      link_kind_o <= link_kind_of('0);
      setup_hit_o <= 1'b0;
      msg_load_q  <= 1'b0;
      msg_kind_q  <= msg_kind_of('0);
    end else begin
      link_hit_o  <= fire_d && kind_link_of(slot_target_d.kind) && phase_d == slot_target_d.phase;
      link_kind_o <= link_kind_of(slot_target_d.kind);
      setup_hit_o <= fire_d && slot_target_d.kind == KIND_SETUP && phase_d == 2'd3;
      msg_load_q  <= fire_d && kind_msg_of(slot_target_d.kind) && phase_d == 2'd0;
      msg_kind_q  <= msg_kind_of(slot_target_d.kind);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < K; index++) begin
        im_ram_o[index] <= '0;
        om_ram_o[index] <= '0;
      end
    end else begin
      for (int unsigned index = 0; index < K; index++) begin
        im_ram_o[index] <= ram_request_of(
            ram_pulse_d && slot_target_d.kind == KIND_IM_RAM && 32'(slot_target_d.a) == index,
            slot_target_d.b
        );
        om_ram_o[index] <= ram_request_of(
            ram_pulse_d && slot_target_d.kind == KIND_OM_RAM && 32'(slot_target_d.a) == index,
            slot_target_d.b
        );
      end
    end
  end

  assign link_a_o = slot_target_q.a;
  assign link_b_o = slot_target_q.b;
  assign link_bit_o = slot_target_q.bit_select;

  assign setup_im_o = slot_target_q.a;
  assign setup_cm_o = slot_target_q.b;

  assign cm_fail_o = cm_fail_q;
  assign cm_silent_o = cm_silent_q;

  // A message injection arms the network for the next valid message of one wire.
  always_comb begin
    msg_inject_o = '0;
    msg_inject_o.load = msg_load_q;
    msg_inject_o.kind = msg_kind_q;
    msg_inject_o.lane = slot_target_q.lane;
    msg_inject_o.im = slot_target_q.a;
    msg_inject_o.om = slot_target_q.b;
    msg_inject_o.count = 16'(MSG_COUNT_ONE);
  end

  // Spare target bits read back as zero and select nothing.
  logic unused_bits;
  assign unused_bits = ^{
    reg_wdata[30:TARGET_W],
    slot_target_q.spare_phase,
    slot_target_q.spare_lane,
    slot_target_q.spare_b,
    slot_target_q.spare_a
  };

  // ---------------------------------------------------------------- REGISTERS
  logic [31:0] done_count;

  rsf_counter #(
      .STEP_W(1)
  ) u_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .clear_i(reg_write && reg_addr == REG_DONE),
      .step_i (slot_end && fire_next),
      .value_o(done_count)
  );

  logic [31:0] read_data;
  logic read_error;

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    unique case (reg_addr)
      REG_TARGET: read_data = 32'(target_q);
      REG_INTERVAL: read_data = 32'(interval_q);
      REG_COUNT: read_data = {repeat_q, 15'd0, count_q};
      REG_DONE: read_data = done_count;
      REG_CM_FAIL: read_data = 32'(cm_fail_q);
      REG_CM_SILENT: read_data = 32'(cm_silent_q);
      default: read_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && read_error;
      reg_rsp_o.rdata <= (reg_req_i.valid && !reg_req_i.write) ? read_data : '0;
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // Hits from the current phase and slot target
  logic link_hit_expected;
  logic [1:0] link_kind_expected;
  logic setup_hit_expected;
  logic msg_load_expected;
  logic [2:0] msg_kind_expected;
  logic ram_pulse_expected;
  rsf_ram_inject_t im_ram_expected[K];
  rsf_ram_inject_t om_ram_expected[K];

  assign link_hit_expected = fire_q && kind_link_of(
      slot_target_q.kind
  ) && phase_i == slot_target_q.phase;
  assign link_kind_expected = link_kind_of(slot_target_q.kind);
  assign setup_hit_expected = fire_q && slot_target_q.kind == KIND_SETUP && phase_i == 2'd3;
  assign msg_load_expected = fire_q && kind_msg_of(slot_target_q.kind) && phase_i == 2'd0;
  assign msg_kind_expected = msg_kind_of(slot_target_q.kind);
  assign ram_pulse_expected = fire_q && phase_i == 2'd0;

  always_comb begin
    for (int unsigned index = 0; index < K; index++) begin
      im_ram_expected[index] = ram_request_of(
        ram_pulse_expected && slot_target_q.kind == KIND_IM_RAM && 32'(slot_target_q.a) == index,
        slot_target_q.b
      );
      om_ram_expected[index] = ram_request_of(
        ram_pulse_expected && slot_target_q.kind == KIND_OM_RAM && 32'(slot_target_q.a) == index,
        slot_target_q.b
      );
    end
  end

  // Assertions sample rst_ni on the clock for disable iff, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  a_one_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {link_hit_o, setup_hit_o, msg_inject_o.load}
  ));
  a_fire_holds_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase_i != 2'd0 |-> $stable(fire_q));
  a_link_hit_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_hit_o == link_hit_expected);
  a_link_kind_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) link_kind_o == link_kind_expected);
  a_setup_hit_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) setup_hit_o == setup_hit_expected);
  a_msg_load_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_inject_o.load == msg_load_expected);
  a_msg_kind_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) msg_inject_o.kind == msg_kind_expected);
  for (genvar index = 0; index < K; index++) begin : g_ram_ahead
    a_im_ram_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        im_ram_o[index] == im_ram_expected[index]);
    a_om_ram_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        om_ram_o[index] == om_ram_expected[index]);
  end
  a_response_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready == $past(
      reg_req_i.valid
  ));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
