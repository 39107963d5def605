// APB tests of rsf_regs, rsf_fault_manager, rsf_fault_inject and rsf_slot_timer for one build.
module regs_harness
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG  = RSF_CFG_FULL,
    parameter string    NAME = "full"
) (
    input  logic clk_i,
    output logic done_o,
    output int   errors_o,
    output int   checks_o
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned N = CFG.ports_per_module;
  localparam int unsigned C = CFG.cms;
  localparam int unsigned IRQ_W = 8;
  localparam int unsigned KINDS = 4;
  localparam int unsigned ERR_W = MAX_LINKS + KINDS;
  localparam int unsigned TIMEOUT_CYCLES = 2 * MCAST_GROUPS;

  // Error vector bits and log codes, as the fault manager section gives them
  localparam int unsigned BIT_CORRECTED = MAX_LINKS;
  localparam int unsigned BIT_UNCORRECTABLE = MAX_LINKS + 1;
  localparam int unsigned BIT_FATAL = MAX_LINKS + 2;
  localparam int unsigned BIT_MESSAGE = MAX_LINKS + 3;
  localparam int unsigned UNIT_IM = 0;
  localparam int unsigned UNIT_OM = 1;
  localparam int unsigned UNIT_CM = 2;
  localparam int unsigned KIND_LINK = 0;
  localparam int unsigned KIND_CORRECTED = 1;
  localparam int unsigned KIND_UNCORRECTABLE = 2;
  localparam int unsigned KIND_FATAL = 3;
  localparam int unsigned KIND_MESSAGE = 4;
  localparam int unsigned IRQ_LINK_TRIP = 0;
  localparam int unsigned IRQ_FATAL = 1;
  localparam int unsigned IRQ_CAPTURE = 2;
  localparam int unsigned IRQ_LINK_ERROR = 3;
  localparam int unsigned IRQ_CORRECTED = 4;
  localparam int unsigned IRQ_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_MESSAGE = 6;
  localparam int unsigned IRQ_RESTART_DONE = 7;
  localparam logic [31:0] IRQ_ALL = 32'hFF;

  // Addresses
  localparam logic [31:0] GLOBAL = 32'h00_0000;
  localparam logic [31:0] FM = 32'h10_0000;
  localparam logic [31:0] CN = 32'h20_0000;
  localparam logic [31:0] MC = 32'h60_0000;
  localparam logic [31:0] INJ = 32'h70_0000;

  function automatic logic [31:0] area_address(int area, int index, int offset);
    return {8'd0, 4'(area), 4'(index), 16'(offset)};
  endfunction

  localparam int G_ID = 'h000;
  localparam int G_BUILD = 'h004;
  localparam int G_CTRL = 'h010;
  localparam int G_CLASS_MAP = 'h014;
  localparam int G_IB_RESERVE = 'h018;
  localparam int G_IB_SHIFT = 'h01C;
  localparam int G_OB_XOFF_ON = 'h020;
  localparam int G_OB_XOFF_OFF = 'h024;
  localparam int G_OB_PORT_XOFF_ON = 'h028;
  localparam int G_STALL_SLOTS = 'h02C;
  localparam int G_SLOT = 'h030;
  localparam int G_IRQ_STATUS = 'h040;
  localparam int G_IRQ_ENABLE = 'h044;

  localparam int F_CM_MASK = 'h000;
  localparam int F_DIRECT_MASK_LO = 'h004;
  localparam int F_DIRECT_MASK_HI = 'h008;
  localparam int F_OM_MASK = 'h00C;
  localparam int F_CM_ACTIVE = 'h010;
  localparam int F_DIRECT_ACTIVE_LO = 'h014;
  localparam int F_DIRECT_ACTIVE_HI = 'h018;
  localparam int F_OM_ACTIVE = 'h01C;
  localparam int F_ERR_WINDOW = 'h020;
  localparam int F_ERR_THRESHOLD = 'h024;
  localparam int F_CM_TRIPPED = 'h028;
  localparam int F_DIRECT_TRIPPED_LO = 'h02C;
  localparam int F_DIRECT_TRIPPED_HI = 'h030;
  localparam int F_FIRST_ERROR = 'h034;
  localparam int F_LOG_COUNT = 'h038;
  localparam int F_LOG = 'h040;
  localparam int F_EVENTS = 'h060;
  localparam int F_RESTART_CM = 'h080;
  localparam int F_RESTART_IM = 'h084;
  localparam int F_RESTART_OM = 'h088;
  localparam int F_MODULE_RESET = 'h08C;
  localparam int F_IM_EPOCH = 'h090;
  localparam int F_IM_ACTIVE = 'h094;

  localparam int I_TARGET = 'h000;
  localparam int I_INTERVAL = 'h004;
  localparam int I_COUNT = 'h008;
  localparam int I_DONE = 'h00C;
  localparam int I_CM_FAIL = 'h010;
  localparam int I_CM_SILENT = 'h014;

  // Expected reset values of the build
  localparam logic [31:0] BUILD_VALUE = (CFG.ib_cells / 16) << 16 | CFG.cms << 8 |
      CFG.ports_per_module << 4 | CFG.modules;
  localparam int XOFF_ON = CFG.ob_cells - 9 * (K + C);
  localparam int XOFF_OFF = XOFF_ON - 128;
  localparam int PORT_XOFF_ON = XOFF_ON;
  localparam logic [31:0] CM_BUILT = (1 << C) - 1;
  localparam logic [31:0] MODULE_BUILT = (1 << K) - 1;

  function automatic logic [63:0] direct_built();
    logic [63:0] built = '0;
    for (int im = 0; im < K; im++) built[im*8+:8] = 8'(MODULE_BUILT);
    return built;
  endfunction

  localparam logic [63:0] DIRECT_BUILT = direct_built();

  // ---------------------------------------------------------------- DUT
  logic rst_n;
  logic [1:0] phase;
  logic [SLOT_W-1:0] slot;
  logic psel;
  logic penable;
  logic pwrite;
  logic [23:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  rsf_ctrl_t ctrl;
  logic [IRQ_W-1:0] irq_cause;
  logic irq;
  rsf_mask_t mask;
  rsf_reg_req_t fm_req;
  rsf_reg_rsp_t fm_rsp;
  rsf_reg_req_t cn_req;
  rsf_reg_rsp_t cn_rsp;
  rsf_reg_req_t im_req[K];
  rsf_reg_rsp_t im_rsp[K];
  rsf_reg_req_t om_req[K];
  rsf_reg_rsp_t om_rsp[K];
  rsf_reg_req_t cm_req[C];
  rsf_reg_rsp_t cm_rsp[C];
  rsf_reg_req_t mc_req;
  rsf_reg_rsp_t mc_rsp[K];
  logic [ERR_W-1:0] im_err[K];
  logic [ERR_W-1:0] om_err[K];
  logic [ERR_W-1:0] cm_err[C];
  rsf_reg_req_t inj_req;
  rsf_reg_rsp_t inj_rsp;
  logic [C-1:0] cm_rst_n;
  logic [K-1:0] im_rst_n;
  logic [K-1:0] om_rst_n;
  logic [K-1:0] im_active;
  logic [K-1:0] om_drained;
  logic [EPOCH_W-1:0] epoch[K];

  rsf_slot_timer #(
      .CFG(CFG)
  ) u_timer (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .phase_o(phase),
      .slot_o (slot)
  );

  rsf_regs #(
      .CFG(CFG)
  ) u_regs (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .phase_i    (phase),
      .slot_i     (slot),
      .psel_i     (psel),
      .penable_i  (penable),
      .pwrite_i   (pwrite),
      .paddr_i    (paddr),
      .pwdata_i   (pwdata),
      .pstrb_i    (pstrb),
      .pprot_i    (pprot),
      .prdata_o   (prdata),
      .pready_o   (pready),
      .pslverr_o  (pslverr),
      .ctrl_o     (ctrl),
      .irq_cause_i(irq_cause),
      .irq_o      (irq),
      .fm_req_o   (fm_req),
      .fm_rsp_i   (fm_rsp),
      .cn_req_o   (cn_req),
      .cn_rsp_i   (cn_rsp),
      .im_req_o   (im_req),
      .im_rsp_i   (im_rsp),
      .om_req_o   (om_req),
      .om_rsp_i   (om_rsp),
      .cm_req_o   (cm_req),
      .cm_rsp_i   (cm_rsp),
      .mc_req_o   (mc_req),
      .mc_rsp_i   (mc_rsp),
      .inj_req_o  (inj_req),
      .inj_rsp_i  (inj_rsp)
  );

  rsf_fault_manager #(
      .CFG(CFG)
  ) u_fault (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .slot_i      (slot),
      .im_err_i    (im_err),
      .om_err_i    (om_err),
      .cm_err_i    (cm_err),
      .om_drained_i(om_drained),
      .mask_o      (mask),
      .im_active_o (im_active),
      .cm_rst_no   (cm_rst_n),
      .im_rst_no   (im_rst_n),
      .om_rst_no   (om_rst_n),
      .epoch_o     (epoch),
      .irq_o       (irq_cause),
      .reg_req_i   (fm_req),
      .reg_rsp_o   (fm_rsp)
  );

  // ---------------------------------------------------------------- INJECTOR
  logic inj_link_hit;
  logic [1:0] inj_link_kind;
  logic [MOD_W-1:0] inj_link_a;
  logic [MOD_W-1:0] inj_link_b;
  logic [1:0] inj_link_bit;
  logic inj_setup_hit;
  logic [MOD_W-1:0] inj_setup_im;
  logic [CM_W-1:0] inj_setup_cm;
  logic [C-1:0] inj_cm_fail;
  logic [C-1:0] inj_cm_silent;
  rsf_msg_inject_t msg_inject;
  rsf_ram_inject_t im_ram[K];
  rsf_ram_inject_t om_ram[K];

  rsf_fault_inject #(
      .CFG(CFG)
  ) u_inject (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .phase_i     (phase),
      .link_hit_o  (inj_link_hit),
      .link_kind_o (inj_link_kind),
      .link_a_o    (inj_link_a),
      .link_b_o    (inj_link_b),
      .link_bit_o  (inj_link_bit),
      .setup_hit_o (inj_setup_hit),
      .setup_im_o  (inj_setup_im),
      .setup_cm_o  (inj_setup_cm),
      .cm_fail_o   (inj_cm_fail),
      .cm_silent_o (inj_cm_silent),
      .msg_inject_o(msg_inject),
      .im_ram_o    (im_ram),
      .om_ram_o    (om_ram),
      .reg_req_i   (inj_req),
      .reg_rsp_o   (inj_rsp)
  );

  // One link XOR, driven by the bench
  rsf_link_beat_t xor_in;
  rsf_link_beat_t xor_out;
  logic xor_hit;
  logic [1:0] xor_bit;
  logic xor_fail;
  logic xor_silent;

  rsf_link_inject u_link_inject (
      .beat_i  (xor_in),
      .hit_i   (xor_hit),
      .bit_i   (xor_bit),
      .fail_i  (xor_fail),
      .silent_i(xor_silent),
      .beat_o  (xor_out)
  );

  // ---------------------------------------------------------------- STAND-INS
  int cn_latency;
  int im_latency[K];
  int om_latency[K];
  int cm_latency[C];
  int mc_latency[K];
  int cn_writes;
  int im_writes[K];
  int om_writes[K];
  int cm_writes[C];
  int mc_writes[K];
  logic [31:0] cn_wdata;
  logic [31:0] im_wdata[K];
  logic [31:0] om_wdata[K];
  logic [31:0] cm_wdata[C];
  logic [31:0] mc_wdata[K];
  logic [15:0] cn_waddr;
  logic [15:0] im_waddr[K];
  logic [15:0] om_waddr[K];
  logic [15:0] cm_waddr[C];
  logic [15:0] mc_waddr[K];

  regs_stub #(
      .ID(16'h2000)
  ) u_cn (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .latency_i   (cn_latency),
      .req_i       (cn_req),
      .rsp_o       (cn_rsp),
      .writes_o    (cn_writes),
      .last_wdata_o(cn_wdata),
      .last_addr_o (cn_waddr)
  );

  for (genvar index = 0; index < K; index++) begin : g_module
    regs_stub #(
        .ID(16'h3000 + 16'(index))
    ) u_im (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .latency_i   (im_latency[index]),
        .req_i       (im_req[index]),
        .rsp_o       (im_rsp[index]),
        .writes_o    (im_writes[index]),
        .last_wdata_o(im_wdata[index]),
        .last_addr_o (im_waddr[index])
    );
    regs_stub #(
        .ID(16'h4000 + 16'(index))
    ) u_om (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .latency_i   (om_latency[index]),
        .req_i       (om_req[index]),
        .rsp_o       (om_rsp[index]),
        .writes_o    (om_writes[index]),
        .last_wdata_o(om_wdata[index]),
        .last_addr_o (om_waddr[index])
    );
    regs_stub #(
        .ID(16'h6000 + 16'(index))
    ) u_mc (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .latency_i   (mc_latency[index]),
        .req_i       (mc_req),
        .rsp_o       (mc_rsp[index]),
        .writes_o    (mc_writes[index]),
        .last_wdata_o(mc_wdata[index]),
        .last_addr_o (mc_waddr[index])
    );
  end

  for (genvar index = 0; index < C; index++) begin : g_cm
    regs_stub #(
        .ID(16'h5000 + 16'(index))
    ) u_cm (
        .clk_i       (clk_i),
        .rst_ni      (rst_n),
        .latency_i   (cm_latency[index]),
        .req_i       (cm_req[index]),
        .rsp_o       (cm_rsp[index]),
        .writes_o    (cm_writes[index]),
        .last_wdata_o(cm_wdata[index]),
        .last_addr_o (cm_waddr[index])
    );
  end

  // ---------------------------------------------------------------- CHECKS
  int errors = 0;
  int checks = 0;

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      errors++;
      if (errors <= 40) $display("[%s] ERROR at %0t: %s", NAME, $time, message);
    end
  endfunction

  // Reference slot count, reset with the DUT
  int cycle;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  function automatic int model_phase();
    return cycle % 4;
  endfunction

  function automatic int model_slot();
    return (cycle / 4) % 65536;
  endfunction

  bit cycle_seen = 1'b0;

  always @(posedge clk_i) cycle_seen <= 1'b1;

  // Sampled on the falling edge, where every output shows the current cycle
  rsf_ctrl_t last_ctrl;
  rsf_mask_t last_mask;
  bit last_valid;

  // The monitor reads the reset as data, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  always @(negedge clk_i) begin
    if (!rst_n) begin
      // An asynchronous reset that starts low never sees a falling edge, so the check waits for
      // the first clock.
      if (cycle_seen) check(!pready, "pready high in reset");
      last_valid <= 1'b0;
    end else begin
      check(32'(phase) == model_phase(), $sformatf("phase %0d expected %0d", phase, model_phase()));
      check(32'(slot) == model_slot(), $sformatf("slot %0d expected %0d", slot, model_slot()));
      check(!pready || (psel && penable), "pready outside the access phase");
      check(!pslverr || pready, "pslverr without pready");
      if (last_valid && model_phase() != 0) begin
        check(ctrl == last_ctrl, "ctrl changed outside phase 0");
        check(mask == last_mask, "mask changed outside phase 0");
      end
      check((32'(mask.cm) & ~CM_BUILT) == 0, "CM beyond the build in service");
      check((64'(mask.direct) & ~DIRECT_BUILT) == 0, "direct link beyond the build in service");
      check((32'(mask.om) & ~MODULE_BUILT) == 0, "OM beyond the build in service");
      last_ctrl  <= ctrl;
      last_mask  <= mask;
      last_valid <= 1'b1;
    end
  end
  // verilator lint_on SYNCASYNCNET

  // ---------------------------------------------------------------- APB MASTER
  int ready_cycle;  // cycle of pready in the last access
  int setup_cycle;

  task automatic idle_bus();
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  endtask

  // Drives from the falling edge; the transfer ends at the rising edge after pready is seen.
  task automatic apb(input bit write, input logic [31:0] address, input logic [31:0] wdata,
                     output logic [31:0] rdata, output logic error);
    int waited = 0;
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address[23:0];
    pwdata = wdata;
    pstrb = 4'($urandom);
    pprot = 3'($urandom);
    setup_cycle = cycle;
    @(negedge clk_i);
    penable = 1'b1;
    while (!pready && waited < TIMEOUT_CYCLES) begin
      @(negedge clk_i);
      waited++;
    end
    check(pready, $sformatf("no pready for address %06h", address));
    rdata = prdata;
    error = pslverr;
    ready_cycle = cycle;
    @(negedge clk_i);
    idle_bus();
  endtask

  task automatic write_ok(logic [31:0] address, logic [31:0] data);
    logic [31:0] rdata;
    logic error;
    apb(1'b1, address, data, rdata, error);
    check(!error, $sformatf("write %06h answered pslverr", address));
  endtask

  task automatic read_expect(logic [31:0] address, logic [31:0] expected, string what);
    logic [31:0] rdata;
    logic error;
    apb(1'b0, address, '0, rdata, error);
    check(!error, $sformatf("read %s (%06h) answered pslverr", what, address));
    check(rdata == expected, $sformatf(
          "read %s (%06h) = %08h expected %08h", what, address, rdata, expected));
  endtask

  task automatic read_value(logic [31:0] address, output logic [31:0] rdata);
    logic error;
    apb(1'b0, address, '0, rdata, error);
    check(!error, $sformatf("read %06h answered pslverr", address));
  endtask

  task automatic expect_slverr(bit write, logic [31:0] address, string what);
    logic [31:0] rdata;
    logic error;
    apb(write, address, 32'($urandom), rdata, error);
    check(error, $sformatf(
          "%s %s (%06h) did not answer pslverr", write ? "write" : "read", what, address));
    check(write || rdata == '0, $sformatf("read %s returned data with pslverr", what));
  endtask

  task automatic cycles(int count);
    repeat (count) @(negedge clk_i);
  endtask

  task automatic to_phase(int target);
    @(negedge clk_i);
    while (model_phase() != target) @(negedge clk_i);
  endtask

  // ---------------------------------------------------------------- RESET
  task automatic apply_reset(bit access_at_release);
    logic [31:0] rdata;
    logic error;
    @(negedge clk_i);
    rst_n = 1'b0;
    for (int im = 0; im < K; im++) begin
      im_err[im] = '0;
      om_err[im] = '0;
    end
    for (int cm = 0; cm < C; cm++) cm_err[cm] = '0;
    cycles(3);
    if (access_at_release) begin
      // The setup phase is sampled by the first rising edge after the release.
      @(negedge clk_i);
      rst_n = 1'b1;
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 24'(G_ID);
      @(negedge clk_i);
      penable = 1'b1;
      while (!pready) @(negedge clk_i);
      rdata = prdata;
      error = pslverr;
      @(negedge clk_i);
      idle_bus();
      check(!error && rdata == 32'h5253_4601, $sformatf(
            "access in the first cycle after reset read %08h error %0b", rdata, error));
    end else begin
      @(negedge clk_i);
      rst_n = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------- GLOBAL REGISTERS
  task automatic test_global_reset();
    logic [31:0] rdata;
    int first_slot;
    read_expect(GLOBAL + G_ID, 32'h5253_4601, "ID");
    read_expect(GLOBAL + G_BUILD, BUILD_VALUE, "BUILD");
    read_expect(GLOBAL + G_CTRL, 0, "CTRL");
    read_expect(GLOBAL + G_CLASS_MAP, 0, "CLASS_MAP");
    read_expect(GLOBAL + G_IB_RESERVE, 16, "IB_RESERVE");
    read_expect(GLOBAL + G_IB_SHIFT, 1, "IB_SHIFT");
    read_expect(GLOBAL + G_OB_XOFF_ON, 32'(XOFF_ON), "OB_XOFF_ON");
    read_expect(GLOBAL + G_OB_XOFF_OFF, 32'(XOFF_OFF), "OB_XOFF_OFF");
    read_expect(GLOBAL + G_OB_PORT_XOFF_ON, 32'(PORT_XOFF_ON), "OB_PORT_XOFF_ON");
    read_expect(GLOBAL + G_STALL_SLOTS, 4096, "STALL_SLOTS");
    read_expect(GLOBAL + G_IRQ_STATUS, 0, "IRQ_STATUS");
    read_expect(GLOBAL + G_IRQ_ENABLE, 0, "IRQ_ENABLE");
    read_value(GLOBAL + G_SLOT, rdata);
    first_slot = setup_cycle / 4;
    check(int'(rdata) >= first_slot && int'(rdata) <= ready_cycle / 4, $sformatf(
          "SLOT read %0d outside slots %0d..%0d", rdata, first_slot, ready_cycle / 4));
    check(ctrl.eager == 0 && ctrl.two_iter == 0 && ctrl.class_map == 0, "ctrl reset");
    check(ctrl.ib_reserve == 16 && ctrl.ib_shift == 1 && ctrl.stall_slots == 4096, "ctrl reset");
    check(
        32'(ctrl.ob_xoff_on) == XOFF_ON && 32'(ctrl.ob_xoff_off) == XOFF_OFF &&
          32'(ctrl.ob_port_xoff_on) == PORT_XOFF_ON,
        "ctrl xoff reset");
  endtask

  // Writes one setting and checks that ctrl_o takes it at the first phase 0 after pready.
  task automatic write_setting(int offset, logic [31:0] value, logic [31:0] field_mask);
    rsf_ctrl_t previous;
    rsf_ctrl_t expected;
    previous = ctrl;
    expected = previous;
    unique case (offset)
      G_CTRL: {expected.two_iter, expected.eager} = value[1:0];
      G_CLASS_MAP: expected.class_map = value[7:0];
      G_IB_RESERVE: expected.ib_reserve = value[11:0];
      G_IB_SHIFT: expected.ib_shift = value[3:0];
      G_OB_XOFF_ON: expected.ob_xoff_on = value[11:0];
      G_OB_XOFF_OFF: expected.ob_xoff_off = value[11:0];
      G_OB_PORT_XOFF_ON: expected.ob_port_xoff_on = value[11:0];
      default: expected.stall_slots = value[15:0];
    endcase
    write_ok(GLOBAL + 32'(offset), value);
    // The task returns one cycle after the pready cycle.
    while (model_phase() != 0) begin
      check(ctrl == previous, $sformatf("setting %03h applied before the slot boundary", offset));
      @(negedge clk_i);
    end
    check(ctrl == expected, $sformatf("setting %03h not applied at the slot boundary", offset));
    read_expect(GLOBAL + 32'(offset), value & field_mask, "setting readback");
  endtask

  task automatic test_global_write();
    int offsets[8] = '{
        G_CTRL,
        G_CLASS_MAP,
        G_IB_RESERVE,
        G_IB_SHIFT,
        G_OB_XOFF_ON,
        G_OB_XOFF_OFF,
        G_OB_PORT_XOFF_ON,
        G_STALL_SLOTS
    };
    logic [31:0] masks[8] = '{32'h3, 32'hFF, 32'hFFF, 32'hF, 32'hFFF, 32'hFFF, 32'hFFF, 32'hFFFF};
    for (int round = 0; round < 6; round++) begin
      for (int index = 0; index < 8; index++) begin
        cycles($urandom_range(0, 5));
        write_setting(offsets[index], $urandom, masks[index]);
      end
    end
    // Read-only registers ignore writes
    write_ok(GLOBAL + G_ID, 32'hFFFF_FFFF);
    write_ok(GLOBAL + G_BUILD, 32'h0);
    read_expect(GLOBAL + G_ID, 32'h5253_4601, "ID after write");
    read_expect(GLOBAL + G_BUILD, BUILD_VALUE, "BUILD after write");
  endtask

  task automatic test_unmapped();
    expect_slverr(1'b0, GLOBAL + 32'h008, "global gap");
    expect_slverr(1'b1, GLOBAL + 32'h034, "global gap");
    expect_slverr(1'b0, GLOBAL + 32'h048, "global gap");
    expect_slverr(1'b0, GLOBAL + 32'hFFFC, "global top");
    expect_slverr(1'b0, GLOBAL + 32'h002, "unaligned global");
    expect_slverr(1'b0, area_address(0, 1, 0), "global module 1");
    expect_slverr(1'b0, area_address(1, 1, 0), "fault manager module 1");
    expect_slverr(1'b0, area_address(2, 3, 0), "control network module 3");
    expect_slverr(1'b1, area_address(6, 1, 0), "multicast module 1");
    expect_slverr(1'b0, area_address(3, K, 'h1000), "IM beyond the build");
    expect_slverr(1'b1, area_address(4, 15, 'h1000), "OM 15");
    expect_slverr(1'b0, area_address(5, C, 0), "CM beyond the build");
    expect_slverr(1'b0, area_address(3, 0, 'h1002), "unaligned IM");
    expect_slverr(1'b0, FM + 32'h03C, "fault manager gap");
    expect_slverr(1'b1, FM + 32'h074, "fault manager gap after the event counters");
    expect_slverr(1'b0, FM + 32'h098, "fault manager top");
    expect_slverr(1'b0, INJ + 32'h018, "injector top");
    expect_slverr(1'b1, INJ + 32'h002, "unaligned injector");
    expect_slverr(1'b0, area_address(7, 1, 0), "injector module 1");
    for (int area = 8; area < 16; area++) begin
      expect_slverr(area[0], area_address(area, 0, 0), $sformatf("area %0d", area));
    end
  endtask

  // ---------------------------------------------------------------- REGISTER BUS
  task automatic set_latency(int latency);
    cn_latency = latency;
    for (int index = 0; index < K; index++) begin
      im_latency[index] = latency;
      om_latency[index] = latency;
      mc_latency[index] = latency;
    end
    for (int index = 0; index < C; index++) cm_latency[index] = latency;
  endtask

  task automatic test_routing();
    logic [31:0] value;
    int previous;
    for (int im = 0; im < K; im++) begin
      value = $urandom;
      previous = im_writes[im];
      write_ok(area_address(3, im, 'h1004), value);
      check(im_writes[im] == previous + 1 && im_wdata[im] == value && im_waddr[im] == 16'h1004,
            $sformatf("IM %0d write not delivered", im));
      read_expect(area_address(3, im, 'h1004), value, $sformatf("IM %0d readback", im));
      read_expect(area_address(3, im, 'h3208), {16'h3000 + 16'(im), 16'd2}, $sformatf(
                  "IM %0d word 2", im));
    end
    for (int om = 0; om < K; om++) begin
      value = $urandom;
      write_ok(area_address(4, om, 'h3110), value);
      check(om_wdata[om] == value && om_waddr[om] == 16'h3110, $sformatf(
            "OM %0d write not delivered", om));
      read_expect(area_address(4, om, 'h3110), value, $sformatf("OM %0d readback", om));
      read_expect(area_address(4, om, 'h0008), {16'h4000 + 16'(om), 16'd2}, $sformatf(
                  "OM %0d word 2", om));
    end
    for (int cm = 0; cm < C; cm++) begin
      value = $urandom;
      write_ok(area_address(5, cm, 'h000C), value);
      check(cm_wdata[cm] == value, $sformatf("CM %0d write not delivered", cm));
      read_expect(area_address(5, cm, 'h000C), value, $sformatf("CM %0d readback", cm));
    end
    value = $urandom;
    write_ok(CN + 32'h0014, value);
    check(cn_wdata == value && cn_waddr == 16'h0014, "control network write not delivered");
    read_expect(CN + 32'h0014, value, "control network readback");
    read_expect(CN + 32'h0018, {16'h2000, 16'd6}, "control network word 6");

    // Multicast: a write reaches every IM copy and a read returns IM 0's copy
    read_expect(MC + 32'h0010, {16'h6000, 16'd4}, "multicast word of IM 0");
    value = $urandom;
    previous = mc_writes[K-1];
    write_ok(MC + 32'h1FFC, value);
    for (int im = 0; im < K; im++) begin
      check(mc_wdata[im] == value && mc_waddr[im] == 16'h1FFC, $sformatf(
            "multicast write missed IM %0d", im));
    end
    check(mc_writes[K-1] == previous + 1, "multicast write count");
    read_expect(MC + 32'h1FFC, value, "multicast readback");
  endtask

  task automatic test_late_units();
    logic [31:0] value;
    int unit_timeout;
    // Answers up to four cycles after valid are taken
    for (int latency = 2; latency <= 4; latency++) begin
      set_latency(latency);
      value = $urandom;
      write_ok(area_address(3, K - 1, 'h2000), value);
      read_expect(area_address(3, K - 1, 'h2000), value, $sformatf("IM answer after %0d", latency));
      read_expect(FM + F_ERR_WINDOW, 256, "fault manager beside late units");
      write_ok(MC + 32'h0004, value);
      read_expect(MC + 32'h0004, value, $sformatf("multicast answer after %0d", latency));
    end
    set_latency(1);

    // The multicast table may hold an access through its clear after reset
    set_latency(MCAST_GROUPS);
    value = $urandom;
    write_ok(MC + 32'h0004, value);
    read_expect(MC + 32'h0004, value, "multicast answer after the length of the clear");
    set_latency(1);

    // Later or never is pslverr, and the next access is normal
    foreach (im_latency[im]) begin
      im_latency[im] = (im % 2 == 0) ? 0 : 5;
      expect_slverr(1'b0, area_address(3, im, 'h1000), $sformatf("IM %0d not answering", im));
      if (im == 0) unit_timeout = ready_cycle - setup_cycle;
      expect_slverr(1'b1, area_address(3, im, 'h1000), $sformatf("IM %0d not answering", im));
      im_latency[im] = 1;
      value = $urandom;
      write_ok(area_address(3, im, 'h1008), value);
      read_expect(area_address(3, im, 'h1008), value, $sformatf("IM %0d after a timeout", im));
    end
    om_latency[0] = 0;
    expect_slverr(1'b0, area_address(4, 0, 0), "OM 0 not answering");
    om_latency[0]   = 1;
    cm_latency[C-1] = 9;
    expect_slverr(1'b0, area_address(5, C - 1, 0), "CM not answering");
    cycles(10);
    cm_latency[C-1] = 1;
    cn_latency = 0;
    expect_slverr(1'b1, CN, "control network not answering");
    cn_latency = 1;
    mc_latency[K-1] = MCAST_GROUPS + 5;
    expect_slverr(1'b1, MC + 32'h0008, "multicast copy answering too late");
    check(ready_cycle - setup_cycle == unit_timeout + MCAST_GROUPS, $sformatf(
          "multicast timeout after %0d cycles, other units after %0d",
          ready_cycle - setup_cycle,
          unit_timeout
          ));
    cycles(8);
    mc_latency[K-1] = 0;
    expect_slverr(1'b1, MC + 32'h0008, "multicast copy not answering");
    read_expect(MC + 32'h000C, {16'h6000, 16'd3}, "multicast read with one copy not answering");
    mc_latency[K-1] = 1;
    mc_latency[0]   = 0;
    expect_slverr(1'b0, MC + 32'h000C, "multicast read with IM 0 not answering");
    mc_latency[0] = 1;
    cycles(4);

    // A unit error is pslverr
    expect_slverr(1'b0, area_address(3, 0, 'hFF00), "IM error");
    expect_slverr(1'b1, area_address(4, K - 1, 'hFF04), "OM error");
    expect_slverr(1'b1, MC + 32'hFF00, "multicast error");
    expect_slverr(1'b0, MC + 32'hFF00, "multicast read error");
    read_expect(CN + 32'h001C, {16'h2000, 16'd7}, "control network after errors");
  endtask

  // ---------------------------------------------------------------- IRQ
  task automatic pulse_error(string unit, int index, int bit_index);
    @(negedge clk_i);
    if (unit == "im") im_err[index][bit_index] = 1'b1;
    else if (unit == "om") om_err[index][bit_index] = 1'b1;
    else cm_err[index][bit_index] = 1'b1;
    @(negedge clk_i);
    if (unit == "im") im_err[index][bit_index] = 1'b0;
    else if (unit == "om") om_err[index][bit_index] = 1'b0;
    else cm_err[index][bit_index] = 1'b0;
  endtask

  // ---------------------------------------------------------------- MASKS
  // Writes a fault-manager mask and checks that mask_o takes it at the first phase 0 at or after
  // the pready cycle.
  task automatic write_mask(int offset, logic [31:0] value);
    rsf_mask_t previous;
    rsf_mask_t expected;
    logic [63:0] direct;
    previous = mask;
    expected = previous;
    direct   = 64'(previous.direct);
    unique case (offset)
      F_CM_MASK: expected.cm = MAX_CMS'(value & CM_BUILT);
      F_DIRECT_MASK_LO: begin
        direct[31:0] = value & DIRECT_BUILT[31:0];
        expected.direct = direct;
      end
      F_DIRECT_MASK_HI: begin
        direct[63:32]   = value & DIRECT_BUILT[63:32];
        expected.direct = direct;
      end
      default:   expected.om = MAX_MODULES'(value & MODULE_BUILT);
    endcase
    cycles($urandom_range(0, 4));
    write_ok(FM + 32'(offset), value);
    // One cycle after pready; the pready cycle itself may have been a boundary.
    if (ready_cycle % 4 == 0) begin
      check(mask == expected, $sformatf("mask %03h not applied at the boundary of pready", offset));
    end else begin
      while (model_phase() != 0) begin
        check(mask == previous, $sformatf("mask %03h applied before the slot boundary", offset));
        @(negedge clk_i);
      end
      check(mask == expected, $sformatf("mask %03h not applied at the slot boundary", offset));
    end
  endtask

  task automatic test_masks();
    read_expect(FM + F_CM_MASK, CM_BUILT, "CM_MASK reset");
    read_expect(FM + F_DIRECT_MASK_LO, DIRECT_BUILT[31:0], "DIRECT_MASK_LO reset");
    read_expect(FM + F_DIRECT_MASK_HI, DIRECT_BUILT[63:32], "DIRECT_MASK_HI reset");
    read_expect(FM + F_OM_MASK, MODULE_BUILT, "OM_MASK reset");
    read_expect(FM + F_CM_ACTIVE, CM_BUILT, "CM_ACTIVE reset");
    read_expect(FM + F_DIRECT_ACTIVE_LO, DIRECT_BUILT[31:0], "DIRECT_ACTIVE_LO reset");
    read_expect(FM + F_DIRECT_ACTIVE_HI, DIRECT_BUILT[63:32], "DIRECT_ACTIVE_HI reset");
    read_expect(FM + F_OM_ACTIVE, MODULE_BUILT, "OM_ACTIVE reset");
    read_expect(FM + F_ERR_WINDOW, 256, "ERR_WINDOW reset");
    read_expect(FM + F_ERR_THRESHOLD, 4, "ERR_THRESHOLD reset");
    read_expect(FM + F_CM_TRIPPED, 0, "CM_TRIPPED reset");
    read_expect(FM + F_FIRST_ERROR, 0, "FIRST_ERROR reset");
    read_expect(FM + F_LOG_COUNT, 0, "LOG_COUNT reset");
    check(
        32'(mask.cm) == CM_BUILT && 64'(mask.direct) == DIRECT_BUILT &&
          32'(mask.om) == MODULE_BUILT,
        "mask_o reset");

    for (int round = 0; round < 12; round++) begin
      logic [31:0] value = $urandom;
      int pick = $urandom_range(0, 3);
      int offset = pick * 4;
      logic [31:0] built = (pick == 0) ? CM_BUILT : (pick == 1) ? DIRECT_BUILT[31:0] :
          (pick == 2) ? DIRECT_BUILT[63:32] : MODULE_BUILT;
      write_mask(offset, value);
      read_expect(FM + 32'(offset), value & built, "mask readback");
      read_expect(FM + 32'(offset + F_CM_ACTIVE), value & built, "active mask readback");
    end

    // Every CM, including those not built, asked into service
    write_mask(F_CM_MASK, 32'hFFFF_FFFF);
    read_expect(FM + F_CM_MASK, CM_BUILT, "CM_MASK with unbuilt CMs");
    check(32'(mask.cm) == CM_BUILT, "unbuilt CM in service");
    write_mask(F_DIRECT_MASK_LO, 32'hFFFF_FFFF);
    write_mask(F_DIRECT_MASK_HI, 32'hFFFF_FFFF);
    write_mask(F_OM_MASK, 32'hFFFF_FFFF);
    check(64'(mask.direct) == DIRECT_BUILT && 32'(mask.om) == MODULE_BUILT, "masks restored");
  endtask

  // ---------------------------------------------------------------- ERROR RATE
  // Raises one link error bit in every cycle of the given phases of the current slot.
  task automatic link_errors_in_slot(string unit, int index, int link, int beats);
    to_phase(0);
    for (int beat = 0; beat < 4; beat++) begin
      if (beat < beats) begin
        if (unit == "om") om_err[index][link] = 1'b1;
        else cm_err[index][link] = 1'b1;
      end
      @(negedge clk_i);
      if (unit == "om") om_err[index][link] = 1'b0;
      else cm_err[index][link] = 1'b0;
    end
  endtask

  task automatic test_error_rate();
    logic [31:0] value;
    int om;
    int im;
    int cm;
    int trip_slot;
    logic [63:0] direct;

    // Only the trip cause is enabled, because every error here is also captured.
    write_ok(GLOBAL + G_IRQ_ENABLE, 1 << IRQ_LINK_TRIP);
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    read_expect(GLOBAL + G_IRQ_ENABLE, 1 << IRQ_LINK_TRIP, "IRQ_ENABLE");
    check(!irq, "irq with nothing pending");
    write_ok(FM + F_ERR_WINDOW, 8);
    write_ok(FM + F_ERR_THRESHOLD, 3);
    cycles(8);

    // Two errored slots, one of them with every beat bad, stay under a threshold of three
    om = K - 1;
    im = 1;
    link_errors_in_slot("om", om, im, 4);
    link_errors_in_slot("om", om, im, 1);
    cycles(48);
    check(mask.direct[im][om], "direct link masked below the threshold");
    read_expect(FM + F_DIRECT_TRIPPED_LO, 0, "DIRECT_TRIPPED below the threshold");
    check(!irq, "irq below the threshold");

    // Two windows with two errored slots each
    link_errors_in_slot("om", om, im, 2);
    link_errors_in_slot("om", om, im, 2);
    cycles(48);
    link_errors_in_slot("om", om, im, 1);
    link_errors_in_slot("om", om, im, 1);
    cycles(48);
    check(mask.direct[im][om], "direct link masked across windows");

    // Third errored slot in one window trips the direct link two boundaries later
    write_ok(FM + F_ERR_WINDOW, 16);
    cycles(4);
    link_errors_in_slot("om", om, im, 1);
    link_errors_in_slot("om", om, im, 3);
    to_phase(0);
    cycles(4);
    to_phase(0);
    trip_slot = model_slot();
    om_err[om][im] = 1'b1;
    @(negedge clk_i);
    om_err[om][im] = 1'b0;
    to_phase(0);
    check(model_slot() == trip_slot + 1, "slot bookkeeping");
    check(mask.direct[im][om], "direct link masked previous the boundary after the trip");
    to_phase(0);
    check(!mask.direct[im][om], "direct link not masked two boundaries after the trip");
    check(irq, "irq not raised by the trip");
    direct = '0;
    direct[im*8+om] = 1'b1;
    read_expect(GLOBAL + G_IRQ_STATUS,
                (1 << IRQ_LINK_TRIP) | (1 << IRQ_CAPTURE) | (1 << IRQ_LINK_ERROR),
                "IRQ_STATUS after the trip");
    read_expect(FM + (im < 4 ? F_DIRECT_TRIPPED_LO : F_DIRECT_TRIPPED_HI),
                im < 4 ? direct[31:0] : direct[63:32], "DIRECT_TRIPPED after the trip");
    read_expect(FM + (im < 4 ? F_DIRECT_MASK_LO : F_DIRECT_MASK_HI),
                im < 4 ? DIRECT_BUILT[31:0] & ~direct[31:0] : DIRECT_BUILT[63:32] & ~direct[63:32],
                "DIRECT_MASK after the trip");
    write_ok(GLOBAL + G_IRQ_STATUS, 1 << IRQ_LINK_TRIP);
    check(!irq, "irq after W1C");
    write_ok(FM + F_DIRECT_TRIPPED_LO, 32'hFFFF_FFFF);
    write_ok(FM + F_DIRECT_TRIPPED_HI, 32'hFFFF_FFFF);
    read_expect(FM + F_DIRECT_TRIPPED_LO, 0, "DIRECT_TRIPPED_LO after W1C");
    write_mask(F_DIRECT_MASK_LO, 32'hFFFF_FFFF);
    write_mask(F_DIRECT_MASK_HI, 32'hFFFF_FFFF);

    // An OM's CM link and a CM's input link both trip the CM
    write_ok(FM + F_ERR_THRESHOLD, 2);
    cm = C - 1;
    link_errors_in_slot("om", 0, K + cm, 4);
    link_errors_in_slot("om", 0, K + cm, 4);
    to_phase(0);
    to_phase(0);
    check(!mask.cm[cm], "CM not masked by its OM link");
    read_expect(FM + F_CM_TRIPPED, 1 << cm, "CM_TRIPPED by an OM link");
    read_expect(FM + F_CM_MASK, CM_BUILT & ~(1 << cm), "CM_MASK after a trip");
    write_ok(FM + F_CM_TRIPPED, 32'hFF);
    write_mask(F_CM_MASK, CM_BUILT);
    check(mask.cm[cm], "CM back in service");
    write_ok(FM + F_ERR_THRESHOLD, 2);
    link_errors_in_slot("cm", 0, K - 1, 1);
    link_errors_in_slot("cm", 0, K - 1, 2);
    to_phase(0);
    to_phase(0);
    check(!mask.cm[0], "CM not masked by its input link");
    check(mask.cm[cm], "other CM masked");
    read_expect(FM + F_CM_TRIPPED, 1, "CM_TRIPPED by a CM input");

    // Threshold 0 never trips
    write_ok(FM + F_CM_TRIPPED, 32'hFF);
    write_mask(F_CM_MASK, CM_BUILT);
    write_ok(FM + F_ERR_THRESHOLD, 0);
    for (int slot_index = 0; slot_index < 6; slot_index++) link_errors_in_slot("cm", cm, 0, 4);
    to_phase(0);
    to_phase(0);
    check(32'(mask.cm) == CM_BUILT, "trip with threshold 0");
    write_ok(FM + F_ERR_THRESHOLD, 4);
    write_ok(FM + F_ERR_WINDOW, 256);
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    value = 0;
  endtask

  // ---------------------------------------------------------------- CAPTURE AND LOG
  function automatic logic [31:0] entry(int event_slot, int unit, int module_index, int link,
                                        int kind);
    return {16'(event_slot), 1'b1, 2'b0, 2'(unit), 3'(module_index), 4'(link), 4'(kind)};
  endfunction

  task automatic test_capture();
    int event_slot;
    logic [31:0] expected[$];
    int count;

    write_ok(FM + F_LOG_COUNT, 0);
    write_ok(FM + F_FIRST_ERROR, 0);
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
    read_expect(FM + F_FIRST_ERROR, 0, "FIRST_ERROR after clear");

    // First error after a clear is kept, later ones go only to the log
    to_phase(2);
    event_slot = model_slot();
    im_err[K-1][BIT_UNCORRECTABLE] = 1'b1;
    @(negedge clk_i);
    im_err[K-1][BIT_UNCORRECTABLE] = 1'b0;
    expected.push_back(entry(event_slot, UNIT_IM, K - 1, 0, KIND_UNCORRECTABLE));
    cycles(3);
    event_slot = model_slot();
    om_err[1][BIT_FATAL] = 1'b1;
    @(negedge clk_i);
    om_err[1][BIT_FATAL] = 1'b0;
    expected.push_back(entry(event_slot, UNIT_OM, 1, 0, KIND_FATAL));
    cycles(2);
    read_expect(FM + F_FIRST_ERROR, expected[0], "FIRST_ERROR");
    read_expect(GLOBAL + G_IRQ_STATUS,
                (1 << IRQ_CAPTURE) | (1 << IRQ_FATAL) | (1 << IRQ_UNCORRECTABLE),
                "IRQ_STATUS after capture and fatal");

    // Same cycle: the lowest source wins capture and log, links once per slot
    write_ok(FM + F_FIRST_ERROR, 0);
    to_phase(1);
    event_slot = model_slot();
    om_err[0][BIT_MESSAGE] = 1'b1;
    cm_err[0][0] = 1'b1;
    im_err[1][BIT_CORRECTED] = 1'b1;
    @(negedge clk_i);
    om_err[0][BIT_MESSAGE]   = 1'b0;
    im_err[1][BIT_CORRECTED] = 1'b0;
    expected.push_back(entry(event_slot, UNIT_IM, 1, 0, KIND_CORRECTED));
    @(negedge clk_i);
    cm_err[0][0] = 1'b0;
    cycles(2);
    read_expect(FM + F_FIRST_ERROR, expected[2], "FIRST_ERROR of simultaneous events");

    // The three events above that were not taken in their cycle are lost to the log, except
    // the CM link, which is still high in the next cycle but already seen this slot.
    read_expect(FM + F_LOG_COUNT, 3, "LOG_COUNT");
    for (int index = 0; index < 3; index++) begin
      read_expect(FM + 32'(F_LOG + 4 * index), expected[index], $sformatf("LOG %0d", index));
    end
    read_expect(FM + 32'(F_LOG + 12), 0, "LOG 3 empty");

    // A CM link and a message error, each alone in its cycle
    to_phase(3);
    event_slot = model_slot();
    cm_err[C-1][2] = 1'b1;
    @(negedge clk_i);
    cm_err[C-1][2] = 1'b0;
    expected.push_back(entry(event_slot, UNIT_CM, C - 1, 2, KIND_LINK));
    event_slot = model_slot();
    om_err[K-1][BIT_MESSAGE] = 1'b1;
    @(negedge clk_i);
    om_err[K-1][BIT_MESSAGE] = 1'b0;
    expected.push_back(entry(event_slot, UNIT_OM, K - 1, 0, KIND_MESSAGE));
    cycles(2);
    read_expect(FM + F_LOG + 12, expected[3], "LOG 3 CM link");
    read_expect(FM + F_LOG + 16, expected[4], "LOG 4 message");

    // Fill past the log size; the ring keeps the last eight
    count = 5;
    for (int index = 0; index < 10; index++) begin
      @(negedge clk_i);
      event_slot = model_slot();
      om_err[index%K][BIT_CORRECTED] = 1'b1;
      @(negedge clk_i);
      om_err[index%K][BIT_CORRECTED] = 1'b0;
      expected.push_back(entry(event_slot, UNIT_OM, index % K, 0, KIND_CORRECTED));
      count++;
    end
    read_expect(FM + F_LOG_COUNT, count, "LOG_COUNT after the fill");
    for (int index = count - 8; index < count; index++) begin
      read_expect(FM + 32'(F_LOG + 4 * (index % 8)), expected[index], $sformatf(
                  "LOG entry of event %0d", index));
    end

    // A clear empties the log
    write_ok(FM + F_LOG_COUNT, 0);
    read_expect(FM + F_LOG_COUNT, 0, "LOG_COUNT after clear");
    read_expect(FM + F_LOG, 0, "LOG 0 after clear");
    write_ok(GLOBAL + G_IRQ_STATUS, IRQ_ALL);
  endtask

  `include "regs_fault_tests.svh"

  // ---------------------------------------------------------------- RESET IN AN ACCESS
  task automatic test_reset_in_access();
    logic [31:0] rdata;
    write_ok(GLOBAL + G_CTRL, 3);
    im_latency[0] = 0;
    @(negedge clk_i);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = area_address(3, 0, 'h1000) & 32'hFF_FFFF;
    @(negedge clk_i);
    penable = 1'b1;
    cycles(2);
    rst_n = 1'b0;
    cycles(3);
    im_latency[0] = 1;
    idle_bus();
    @(negedge clk_i);
    rst_n = 1'b1;
    read_expect(GLOBAL + G_CTRL, 0, "CTRL after reset in an access");
    check(ctrl.eager == 1'b0 && ctrl.two_iter == 1'b0, "ctrl_o after reset in an access");
    read_value(area_address(3, 0, 'h1000), rdata);
    check(rdata == {16'h3000, 16'd0}, "IM register after reset in an access");
  endtask

  // ---------------------------------------------------------------- SEQUENCE
  initial begin
    done_o = 1'b0;
    idle_bus();
    rst_n = 1'b0;
    set_latency(1);
    om_drained = '1;
    for (int im = 0; im < K; im++) begin
      im_err[im] = '0;
      om_err[im] = '0;
    end
    for (int cm = 0; cm < C; cm++) cm_err[cm] = '0;

    apply_reset(1'b1);
    test_global_reset();
    test_global_write();
    test_unmapped();
    test_routing();
    test_late_units();
    apply_reset(1'b0);
    test_masks();
    test_error_rate();
    test_capture();
    test_events();
    test_restart();
    test_module_restart();
    test_inject_schedule();
    test_inject_xor();
    test_reset_in_access();
    apply_reset(1'b1);
    test_global_reset();

    $display("[%s] finished with %0d errors", NAME, errors);
    done_o = 1'b1;
  end

  assign errors_o = errors;
  assign checks_o = checks;

endmodule
