// APB4 slave with the global registers and the register-bus fan-out to every unit.
module rsf_regs
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    parameter int unsigned IRQ_W = 8,
    localparam int unsigned K = CFG.modules,
    localparam int unsigned C = CFG.cms
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic      [       1:0] phase_i,
    input  logic      [SLOT_W-1:0] slot_i,
    // APB4
    input  logic                   psel_i,
    input  logic                   penable_i,
    input  logic                   pwrite_i,
    input  logic      [      23:0] paddr_i,
    input  logic      [      31:0] pwdata_i,
    input  logic      [       3:0] pstrb_i,
    input  logic      [       2:0] pprot_i,
    output logic      [      31:0] prdata_o,
    output logic                   pready_o,
    output logic                   pslverr_o,
    // Settings and interrupt
    output rsf_ctrl_t              ctrl_o,
    input  logic      [ IRQ_W-1:0] irq_cause_i,
    output logic                   irq_o,
    // Register bus
    output reg_req_t               fm_req_o,
    input  reg_rsp_t               fm_rsp_i,
    output reg_req_t               cn_req_o,
    input  reg_rsp_t               cn_rsp_i,
    output reg_req_t               im_req_o   [K],
    input  reg_rsp_t               im_rsp_i   [K],
    output reg_req_t               om_req_o   [K],
    input  reg_rsp_t               om_rsp_i   [K],
    output reg_req_t               cm_req_o   [C],
    input  reg_rsp_t               cm_rsp_i   [C],
    output reg_req_t               mc_req_o,
    input  reg_rsp_t               mc_rsp_i   [K],
    output reg_req_t               inj_req_o,
    input  reg_rsp_t               inj_rsp_i
);

  // ---------------------------------------------------------------- ADDRESS MAP
  localparam logic [3:0] AREA_GLOBAL = 4'd0;
  localparam logic [3:0] AREA_FM = 4'd1;
  localparam logic [3:0] AREA_CN = 4'd2;
  localparam logic [3:0] AREA_IM = 4'd3;
  localparam logic [3:0] AREA_OM = 4'd4;
  localparam logic [3:0] AREA_CM = 4'd5;
  localparam logic [3:0] AREA_MC = 4'd6;
  localparam logic [3:0] AREA_INJ = 4'd7;

  // Bit of each target in the request valid vector
  localparam int unsigned TARGET_FM = 0;
  localparam int unsigned TARGET_CN = 1;
  localparam int unsigned TARGET_MC = 2;
  localparam int unsigned TARGET_INJ = 3;
  localparam int unsigned TARGET_IM = 4;
  localparam int unsigned TARGET_OM = TARGET_IM + K;
  localparam int unsigned TARGET_CM = TARGET_OM + K;
  localparam int unsigned TARGETS = TARGET_CM + C;

  localparam logic [15:0] REG_ID = 16'h000;
  localparam logic [15:0] REG_BUILD = 16'h004;
  localparam logic [15:0] REG_CTRL = 16'h010;
  localparam logic [15:0] REG_CLASS_MAP = 16'h014;
  localparam logic [15:0] REG_IB_RESERVE = 16'h018;
  localparam logic [15:0] REG_IB_SHIFT = 16'h01C;
  localparam logic [15:0] REG_OB_XOFF_ON = 16'h020;
  localparam logic [15:0] REG_OB_XOFF_OFF = 16'h024;
  localparam logic [15:0] REG_OB_PORT_XOFF_ON = 16'h028;
  localparam logic [15:0] REG_STALL_SLOTS = 16'h02C;
  localparam logic [15:0] REG_SLOT = 16'h030;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h040;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h044;

  // ---------------------------------------------------------------- RESET VALUES
  localparam int unsigned THRESHOLD_W = CELL_ADDR_W + 1;
  localparam logic [31:0] ID_VALUE = 32'h5253_4601;
  localparam logic [31:0] BUILD_VALUE = {
    4'd0, 12'(CFG.ib_cells >> 4), 4'd0, 4'(CFG.cms), 4'(CFG.ports_per_module), 4'(CFG.modules)
  };

  // xoff leaves room for nine slots of arrivals on every link. The output buffer keeps its own
  // reserve on top, which no setting can remove.
  localparam int unsigned XOFF_HEADROOM = 9 * (CFG.modules + CFG.cms);
  localparam int unsigned XOFF_HYSTERESIS = 128;
  localparam logic [THRESHOLD_W-1:0] OB_XOFF_ON_RESET = THRESHOLD_W'(CFG.ob_cells - XOFF_HEADROOM);
  localparam logic [THRESHOLD_W-1:0] OB_XOFF_OFF_RESET =
      THRESHOLD_W'(CFG.ob_cells - XOFF_HEADROOM - XOFF_HYSTERESIS);
  localparam logic [THRESHOLD_W-1:0] OB_PORT_XOFF_ON_RESET = OB_XOFF_ON_RESET;
  localparam logic [THRESHOLD_W-1:0] IB_RESERVE_RESET = THRESHOLD_W'(16);
  localparam logic [3:0] IB_SHIFT_RESET = 4'd1;
  localparam logic [15:0] STALL_SLOTS_RESET = 16'd4096;

  // A unit must answer one cycle after valid. Up to this many cycles are waited for before the
  // access ends with pslverr. The multicast table holds an access through its clear after reset,
  // so it gets the clear's length on top.
  localparam int unsigned RESPONSE_LIMIT = 4;
  localparam int unsigned MC_RESPONSE_LIMIT = MCAST_GROUPS + RESPONSE_LIMIT;
  localparam int unsigned WAIT_W = $clog2(MC_RESPONSE_LIMIT + 1);

  typedef enum logic [1:0] {
    StIdle,
    StWait,
    StRespond
  } state_e;

  // ---------------------------------------------------------------- DECODE
  logic [3:0] area;
  logic [3:0] module_index;
  logic [15:0] offset;
  logic module_in_build;
  logic global_access;
  logic unit_access;
  logic [TARGETS-1:0] target_decode;

  assign area = paddr_i[23:20];
  assign module_index = paddr_i[19:16];
  assign offset = paddr_i[15:0];

  always_comb begin
    unique case (area)
      AREA_GLOBAL, AREA_FM, AREA_CN, AREA_MC, AREA_INJ: module_in_build = module_index == '0;
      AREA_IM, AREA_OM: module_in_build = 32'(module_index) < K;
      AREA_CM: module_in_build = 32'(module_index) < C;
      default: module_in_build = 1'b0;
    endcase
  end

  assign global_access = area == AREA_GLOBAL && module_in_build;
  assign unit_access   = area != AREA_GLOBAL && module_in_build && offset[1:0] == '0;

  always_comb begin
    target_decode = '0;
    target_decode[TARGET_FM] = area == AREA_FM;
    target_decode[TARGET_CN] = area == AREA_CN;
    target_decode[TARGET_MC] = area == AREA_MC;
    target_decode[TARGET_INJ] = area == AREA_INJ;
    for (int unsigned index = 0; index < K; index++) begin
      target_decode[TARGET_IM+index] = area == AREA_IM && 32'(module_index) == index;
      target_decode[TARGET_OM+index] = area == AREA_OM && 32'(module_index) == index;
    end
    for (int unsigned index = 0; index < C; index++) begin
      target_decode[TARGET_CM+index] = area == AREA_CM && 32'(module_index) == index;
    end
  end

  // ---------------------------------------------------------------- TRANSFER CONTROL
  state_e state_q;
  logic start;
  logic [3:0] area_q;
  logic [3:0] module_q;
  logic req_valid_q;
  logic [TARGETS-1:0] target_valid_q;  // request valid per target, decoded a cycle ahead
  logic req_write_q;
  logic [15:0] req_addr_q;
  logic [31:0] req_wdata_q;
  logic [WAIT_W-1:0] wait_q;
  logic pready_q;
  logic pslverr_q;
  logic [31:0] prdata_q;

  logic unit_ready;
  logic unit_error;
  logic [31:0] unit_rdata;
  logic timed_out;

  assign start = state_q == StIdle && psel_i;
  assign timed_out = 32'(wait_q) == ((area_q == AREA_MC) ? MC_RESPONSE_LIMIT : RESPONSE_LIMIT);

  // ---------------------------------------------------------------- GLOBAL REGISTERS
  logic global_write;
  logic global_error;
  logic [31:0] global_rdata;

  rsf_ctrl_t ctrl_q;  // written by software
  rsf_ctrl_t ctrl_applied_q;  // seen by the units from phase 0
  logic [IRQ_W-1:0] irq_status_q;
  logic [IRQ_W-1:0] irq_enable_q;

  assign global_write = start && global_access && pwrite_i;

  always_comb begin
    global_rdata = '0;
    global_error = 1'b0;
    unique case (offset)
      REG_ID: global_rdata = ID_VALUE;
      REG_BUILD: global_rdata = BUILD_VALUE;
      REG_CTRL: global_rdata = {30'd0, ctrl_q.two_iter, ctrl_q.eager};
      REG_CLASS_MAP: global_rdata = 32'(ctrl_q.class_map);
      REG_IB_RESERVE: global_rdata = 32'(ctrl_q.ib_reserve);
      REG_IB_SHIFT: global_rdata = 32'(ctrl_q.ib_shift);
      REG_OB_XOFF_ON: global_rdata = 32'(ctrl_q.ob_xoff_on);
      REG_OB_XOFF_OFF: global_rdata = 32'(ctrl_q.ob_xoff_off);
      REG_OB_PORT_XOFF_ON: global_rdata = 32'(ctrl_q.ob_port_xoff_on);
      REG_STALL_SLOTS: global_rdata = 32'(ctrl_q.stall_slots);
      REG_SLOT: global_rdata = 32'(slot_i);
      REG_IRQ_STATUS: global_rdata = 32'(irq_status_q);
      REG_IRQ_ENABLE: global_rdata = 32'(irq_enable_q);
      default: global_error = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q <= '{
          eager: 1'b0,
          two_iter: 1'b0,
          class_map: '0,
          ib_reserve: IB_RESERVE_RESET,
          ib_shift: IB_SHIFT_RESET,
          ob_xoff_on: OB_XOFF_ON_RESET,
          ob_xoff_off: OB_XOFF_OFF_RESET,
          ob_port_xoff_on: OB_PORT_XOFF_ON_RESET,
          stall_slots: STALL_SLOTS_RESET
      };
      irq_enable_q <= '0;
    end else if (global_write) begin
      unique case (offset)
        REG_CTRL: begin
          ctrl_q.eager <= pwdata_i[0];
          ctrl_q.two_iter <= pwdata_i[1];
        end
        REG_CLASS_MAP: ctrl_q.class_map <= pwdata_i[7:0];
        REG_IB_RESERVE: ctrl_q.ib_reserve <= pwdata_i[THRESHOLD_W-1:0];
        REG_IB_SHIFT: ctrl_q.ib_shift <= pwdata_i[3:0];
        REG_OB_XOFF_ON: ctrl_q.ob_xoff_on <= pwdata_i[THRESHOLD_W-1:0];
        REG_OB_XOFF_OFF: ctrl_q.ob_xoff_off <= pwdata_i[THRESHOLD_W-1:0];
        REG_OB_PORT_XOFF_ON: ctrl_q.ob_port_xoff_on <= pwdata_i[THRESHOLD_W-1:0];
        REG_STALL_SLOTS: ctrl_q.stall_slots <= pwdata_i[15:0];
        REG_IRQ_ENABLE: irq_enable_q <= pwdata_i[IRQ_W-1:0];
        default: ;
      endcase
    end
  end

  // A cause that fires in the cycle of its W1C write stays set.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~((global_write && offset == REG_IRQ_STATUS) ?
          pwdata_i[IRQ_W-1:0] : '0)) | irq_cause_i;
    end
  end

  assign irq_o = (irq_status_q & irq_enable_q) != '0;

  // Settings move to the units on the edge into phase 0, so they hold for a whole slot.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_applied_q <= '{
          eager: 1'b0,
          two_iter: 1'b0,
          class_map: '0,
          ib_reserve: IB_RESERVE_RESET,
          ib_shift: IB_SHIFT_RESET,
          ob_xoff_on: OB_XOFF_ON_RESET,
          ob_xoff_off: OB_XOFF_OFF_RESET,
          ob_port_xoff_on: OB_PORT_XOFF_ON_RESET,
          stall_slots: STALL_SLOTS_RESET
      };
    end else if (phase_i == 2'd3) begin
      ctrl_applied_q <= ctrl_q;
    end
  end

  assign ctrl_o = ctrl_applied_q;

  // ---------------------------------------------------------------- RESPONSE SELECT
  // Multicast table writes go to every IM, so a write ends once all of them have answered. A read
  // is answered by IM 0 alone.
  logic [K-1:0] mc_ready;
  logic [K-1:0] mc_seen_q;
  logic mc_error_q;
  logic [31:0] mc_rdata_q;
  logic mc_error;

  always_comb begin
    mc_error = mc_error_q;
    for (int unsigned im = 0; im < K; im++) begin
      mc_ready[im] = mc_rsp_i[im].ready;
      if (req_write_q || im == 0) begin
        mc_error |= mc_rsp_i[im].ready && mc_rsp_i[im].error;
      end
    end
  end

  always_comb begin
    unit_ready = 1'b0;
    unit_error = 1'b0;
    unit_rdata = '0;
    unique case (area_q)
      AREA_FM: begin
        unit_ready = fm_rsp_i.ready;
        unit_error = fm_rsp_i.error;
        unit_rdata = fm_rsp_i.rdata;
      end
      AREA_CN: begin
        unit_ready = cn_rsp_i.ready;
        unit_error = cn_rsp_i.error;
        unit_rdata = cn_rsp_i.rdata;
      end
      AREA_INJ: begin
        unit_ready = inj_rsp_i.ready;
        unit_error = inj_rsp_i.error;
        unit_rdata = inj_rsp_i.rdata;
      end
      AREA_IM: begin
        for (int unsigned im = 0; im < K; im++) begin
          if (32'(module_q) == im) begin
            unit_ready = im_rsp_i[im].ready;
            unit_error = im_rsp_i[im].error;
            unit_rdata = im_rsp_i[im].rdata;
          end
        end
      end
      AREA_OM: begin
        for (int unsigned om = 0; om < K; om++) begin
          if (32'(module_q) == om) begin
            unit_ready = om_rsp_i[om].ready;
            unit_error = om_rsp_i[om].error;
            unit_rdata = om_rsp_i[om].rdata;
          end
        end
      end
      AREA_CM: begin
        for (int unsigned cm = 0; cm < C; cm++) begin
          if (32'(module_q) == cm) begin
            unit_ready = cm_rsp_i[cm].ready;
            unit_error = cm_rsp_i[cm].error;
            unit_rdata = cm_rsp_i[cm].rdata;
          end
        end
      end
      AREA_MC: begin
        unit_ready = req_write_q ? (mc_seen_q | mc_ready) == '1 : mc_seen_q[0] || mc_ready[0];
        unit_error = mc_error;
        unit_rdata = mc_rsp_i[0].ready ? mc_rsp_i[0].rdata : mc_rdata_q;
      end
      default: ;
    endcase
  end

  // ---------------------------------------------------------------- STATE
  logic waiting;
  assign waiting = state_q == StWait && wait_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      area_q <= '0;
      module_q <= '0;
      req_valid_q <= 1'b0;
      req_write_q <= 1'b0;
      req_addr_q <= '0;
      req_wdata_q <= '0;
      wait_q <= '0;
      mc_seen_q <= '0;
      mc_error_q <= 1'b0;
      mc_rdata_q <= '0;
      pready_q <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q <= '0;
    end else begin
      req_valid_q <= 1'b0;
      pready_q <= 1'b0;
      unique case (state_q)
        StIdle: begin
          if (start) begin
            area_q <= area;
            module_q <= module_index;
            req_write_q <= pwrite_i;
            req_addr_q <= offset;
            req_wdata_q <= pwdata_i;
            if (unit_access) begin
              state_q <= StWait;
              req_valid_q <= 1'b1;
              wait_q <= '0;
              mc_seen_q <= '0;
              mc_error_q <= 1'b0;
            end else begin
              state_q   <= StRespond;
              pready_q  <= 1'b1;
              pslverr_q <= !global_access || global_error;
              prdata_q  <= (global_access && !pwrite_i) ? global_rdata : '0;
            end
          end
        end
        StWait: begin
          wait_q <= wait_q + 1'b1;
          mc_seen_q <= mc_seen_q | mc_ready;
          mc_error_q <= mc_error;
          if (mc_rsp_i[0].ready) begin
            mc_rdata_q <= mc_rsp_i[0].rdata;
          end
          if (waiting && unit_ready) begin
            state_q   <= StRespond;
            pready_q  <= 1'b1;
            pslverr_q <= unit_error;
            prdata_q  <= (req_write_q || unit_error) ? '0 : unit_rdata;
          end else if (timed_out) begin
            state_q   <= StRespond;
            pready_q  <= 1'b1;
            pslverr_q <= 1'b1;
            prdata_q  <= '0;
          end
        end
        default: begin
          state_q <= StIdle;
        end
      endcase
    end
  end

  assign pready_o  = pready_q;
  assign pslverr_o = pready_q && pslverr_q;
  assign prdata_o  = prdata_q;

  // ---------------------------------------------------------------- REGISTER BUS
  reg_req_t bus_req;

  // Each valid leaves its own flop, so no decode sits between the register and the port.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_valid_q <= '0;
    end else begin
      target_valid_q <= (start && unit_access) ? target_decode : '0;
    end
  end

  always_comb begin
    bus_req = '0;
    bus_req.valid = 1'b0;
    bus_req.write = req_write_q;
    bus_req.addr = req_addr_q;
    bus_req.wdata = req_wdata_q;
  end

  always_comb begin
    fm_req_o = bus_req;
    fm_req_o.valid = target_valid_q[TARGET_FM];
    cn_req_o = bus_req;
    cn_req_o.valid = target_valid_q[TARGET_CN];
    mc_req_o = bus_req;
    mc_req_o.valid = target_valid_q[TARGET_MC];
    inj_req_o = bus_req;
    inj_req_o.valid = target_valid_q[TARGET_INJ];
    for (int unsigned index = 0; index < K; index++) begin
      im_req_o[index] = bus_req;
      im_req_o[index].valid = target_valid_q[TARGET_IM+index];
      om_req_o[index] = bus_req;
      om_req_o[index].valid = target_valid_q[TARGET_OM+index];
    end
    for (int unsigned index = 0; index < C; index++) begin
      cm_req_o[index] = bus_req;
      cm_req_o[index].valid = target_valid_q[TARGET_CM+index];
    end
  end

  // pstrb and pprot are ignored by design.
  logic unused_apb;
  assign unused_apb = ^{pstrb_i, pprot_i};

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_ni on the clock for disable iff, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  a_fm_valid_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_valid_q[TARGET_FM] == (req_valid_q && area_q == AREA_FM));
  a_cn_valid_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_valid_q[TARGET_CN] == (req_valid_q && area_q == AREA_CN));
  a_mc_valid_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_valid_q[TARGET_MC] == (req_valid_q && area_q == AREA_MC));
  a_inj_valid_decoded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      target_valid_q[TARGET_INJ] == (req_valid_q && area_q == AREA_INJ));
  for (genvar index = 0; index < K; index++) begin : g_module_valid
    a_im_valid_decoded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        target_valid_q[TARGET_IM+index] ==
        (req_valid_q && area_q == AREA_IM && 32'(module_q) == index));
    a_om_valid_decoded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        target_valid_q[TARGET_OM+index] ==
        (req_valid_q && area_q == AREA_OM && 32'(module_q) == index));
  end
  for (genvar index = 0; index < C; index++) begin : g_cm_valid
    a_cm_valid_decoded :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        target_valid_q[TARGET_CM+index] ==
        (req_valid_q && area_q == AREA_CM && 32'(module_q) == index));
  end

  a_pready_in_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  a_pslverr_with_pready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> pready_o);
  a_prdata_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(prdata_o) |-> pready_o);
  a_master_holds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      psel_i && penable_i && !pready_o |=> psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pwdata_i
  ));
  a_ctrl_at_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      ctrl_o
  ) |-> phase_i == 2'd0);
  a_one_request :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid_q |=> !req_valid_q);
  a_access_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StWait |-> 32'(wait_q) <= ((area_q == AREA_MC) ? MC_RESPONSE_LIMIT : RESPONSE_LIMIT));
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
