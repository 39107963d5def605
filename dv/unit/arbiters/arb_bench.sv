// Input arbiters, output arbiters and control network of one build, with a model of the input buffers.
// verilator lint_off UNUSEDSIGNAL
// Bench tasks take int arguments that carry small indices.
module arb_bench
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL
) (
    input  logic clk,
    input  logic active,
    output logic done,
    output int   errors
);

  localparam int unsigned K = CFG.modules;
  localparam int unsigned CMS = CFG.cms;
  localparam int unsigned QUEUES = 2 * K;  // unicast queues in use
  localparam int unsigned PLAN_FIELDS = 7;
  localparam int unsigned PLAN_HISTORY = 16;  // slots of RTL plans kept for hand checks
  localparam int unsigned IB_CELLS = CFG.ib_cells;

  localparam int unsigned F_DIRECT_VALID = 0;
  localparam int unsigned F_DIRECT_CLS = 1;
  localparam int unsigned F_BULK_VALID = 3;
  localparam int unsigned F_BULK_OM = 4;
  localparam int unsigned F_BULK_COUNT0 = 5;
  localparam int unsigned F_BULK_COUNT1 = 6;

  localparam logic [2:0] KIND_REQ = 3'd1;
  localparam logic [2:0] KIND_GNT = 3'd2;
  localparam logic [2:0] KIND_ACC = 3'd3;
  localparam logic [2:0] KIND_CNF = 3'd4;
  localparam logic [2:0] KIND_XOFF = 3'd5;

  typedef struct packed {
    logic             load;
    logic [2:0]       kind;
    logic             lane;
    logic [MOD_W-1:0] im;
    logic [MOD_W-1:0] om;
    logic [15:0]      count;
  } inject_t;

  // ---------------------------------------------------------------- MODEL
  import "DPI-C" function void arb_model_init(
    int modules,
    int cms
  );
  import "DPI-C" function void arb_model_set_mode(
    int eager,
    int two_iter
  );
  import "DPI-C" function void arb_model_set_cm_mask(int cm_mask);
  import "DPI-C" function void arb_model_set_direct_mask(
    int im,
    int om_bits
  );
  import "DPI-C" function void arb_model_set_om_mask(int om_bits);
  import "DPI-C" function void arb_model_set_xoff(
    int om,
    int class_bits
  );
  import "DPI-C" function void arb_model_enqueue(
    int im,
    int queue_index,
    int cells
  );
  import "DPI-C" function void arb_model_credit(
    int im,
    int queue_index,
    int cells
  );
  import "DPI-C" function void arb_model_slot();
  import "DPI-C" function int arb_model_plan(
    int im,
    int field
  );
  import "DPI-C" function int arb_model_pv(
    int im,
    int queue_index
  );
  import "DPI-C" function int arb_model_accept_ptr(int im);
  import "DPI-C" function int arb_model_grant_ptr(int om);

  // ---------------------------------------------------------------- DESIGN
  logic rst_n;
  logic [1:0] phase;
  rsf_ctrl_t ctrl;
  rsf_mask_t mask;
  inject_t inject;

  rsf_queue_counts_t enq_counts[K];
  logic credit_valid[K];
  rsf_queue_counts_t credit[K];
  logic plan_valid[K];
  rsf_plan_t plan[K];

  rsf_req_msg_t im_req[K][LANES][K];
  rsf_req_msg_t om_req[K][LANES][K];
  rsf_ack_msg_t om_gnt[K][LANES][K];
  rsf_ack_msg_t im_gnt[K][LANES][K];
  rsf_ack_msg_t im_acc[K][LANES][K];
  rsf_ack_msg_t om_acc[K][LANES][K];
  rsf_ack_msg_t om_cnf[K][LANES][K];
  rsf_ack_msg_t im_cnf[K][LANES][K];
  logic [NUM_CLASSES-1:0] om_xoff[K];
  rsf_xoff_msg_t im_xoff[K][K];

  rsf_reg_req_t ia_reg_req[K];
  rsf_reg_rsp_t ia_reg_rsp[K];
  rsf_reg_req_t oa_reg_req[K];
  rsf_reg_rsp_t oa_reg_rsp[K];
  rsf_reg_req_t cn_reg_req;
  rsf_reg_rsp_t cn_reg_rsp;

  logic mc_head_valid[NUM_CLASSES];
  logic [7:0] mc_head_oms[NUM_CLASSES];

  // Taps of the state that is compared every slot
  logic [IM_QUEUES-1:0][11:0] pv_tap[K];
  logic [MOD_W-1:0] accept_ptr_tap[K];
  logic [MOD_W-1:0] grant_ptr_tap[K];
  logic [31:0] ia_counter_tap[K][4];
  logic [31:0] oa_counter_tap[K][3];
  logic [4:0] ia_parity[K];
  logic [4:0] oa_parity[K];
  int ia_parity_pulses[K][5];  // cycles with each bit of parity_error_o set
  int oa_parity_pulses[K][5];

  assign mc_head_valid = '{default: 1'b0};
  assign mc_head_oms   = '{default: 8'h00};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= 2'd0;
    end else begin
      phase <= phase + 2'd1;
    end
  end

  for (genvar i = 0; i < K; i++) begin : g_im
    rsf_input_arbiter #(
        .CFG(CFG)
    ) u_ia (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .im_index_i     (MOD_W'(i)),
        .phase_i        (phase),
        .ctrl_i         (ctrl),
        .mask_i         (mask),
        .enq_counts_i   (enq_counts[i]),
        .plan_valid_o   (plan_valid[i]),
        .plan_o         (plan[i]),
        .credit_valid_i (credit_valid[i]),
        .credit_i       (credit[i]),
        .req_o          (im_req[i]),
        .gnt_i          (im_gnt[i]),
        .acc_o          (im_acc[i]),
        .cnf_i          (im_cnf[i]),
        .xoff_i         (im_xoff[i]),
        .mc_head_valid_i(mc_head_valid),
        .mc_head_oms_i  (mc_head_oms),
        .reg_req_i      (ia_reg_req[i]),
        .reg_rsp_o      (ia_reg_rsp[i]),
        .parity_error_o (ia_parity[i])
    );

    assign pv_tap[i] = u_ia.pv;
    assign accept_ptr_tap[i] = MOD_W'(u_ia.accept_ptr);
    for (genvar n = 0; n < 4; n++) begin : g_counter
      assign ia_counter_tap[i][n] = u_ia.counter_value[n];
    end
  end

  for (genvar j = 0; j < K; j++) begin : g_om
    logic xoff[NUM_CLASSES];

    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      assign xoff[c] = om_xoff[j][c];
    end

    rsf_output_arbiter #(
        .CFG(CFG)
    ) u_oa (
        .clk_i     (clk),
        .rst_ni    (rst_n),
        .om_index_i(MOD_W'(j)),
        .phase_i   (phase),
        .ctrl_i    (ctrl),
        .mask_i    (mask),
        .req_i     (om_req[j]),
        .gnt_o     (om_gnt[j]),
        .acc_i     (om_acc[j]),
        .cnf_o     (om_cnf[j]),
        .xoff_i    (xoff),
        .reg_req_i (oa_reg_req[j]),
        .reg_rsp_o (oa_reg_rsp[j]),
        .parity_error_o(oa_parity[j])
    );

    assign grant_ptr_tap[j] = MOD_W'(u_oa.grant_ptr);
    assign oa_counter_tap[j][0] = u_oa.grants_value;
    assign oa_counter_tap[j][1] = u_oa.confirms_value;
    assign oa_counter_tap[j][2] = u_oa.parity_errors_value;
  end

  rsf_control_network #(
      .CFG     (CFG),
      .inject_t(inject_t)
  ) u_network (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .im_req_i (im_req),
      .om_req_o (om_req),
      .om_gnt_i (om_gnt),
      .im_gnt_o (im_gnt),
      .im_acc_i (im_acc),
      .om_acc_o (om_acc),
      .om_cnf_i (om_cnf),
      .im_cnf_o (im_cnf),
      .om_xoff_i(om_xoff),
      .im_xoff_o(im_xoff),
      .inject_i (inject),
      .reg_req_i(cn_reg_req),
      .reg_rsp_o(cn_reg_rsp)
  );

  // ---------------------------------------------------------------- BENCH STATE
  int unsigned checks;
  int unsigned slot;
  bit model_on;

  // Input buffer model: cells queued per IM and queue, and the reports due
  int q_len[K][IM_QUEUES];
  int arrivals[K][IM_QUEUES];
  int planned[K][IM_QUEUES];
  int cut[K][IM_QUEUES];
  bit plan_seen[K];
  int cut_percent;

  // Settings for the next slot, and those in force
  bit next_eager;
  bit next_two_iter;
  int next_cm_mask;
  int next_direct[K];
  int next_om_mask;
  int next_xoff[K];
  inject_t next_inject;

  // Model results of the slot just run, and the plans the RTL handed out
  int model_plan[K][PLAN_FIELDS];
  int rtl_plan[PLAN_HISTORY][K][PLAN_FIELDS];
  int rtl_drop[PLAN_HISTORY][K];  // direct_drop of each plan, checked by hand
  int grants_seen;

  function automatic int direct_all();
    return (1 << K) - 1;
  endfunction

  task automatic fail(input string message);
    errors++;
    if (errors <= 20) $display("TEST FAILED: slot %0d %s", slot, message);
  endtask

  task automatic expect_int(input int seen, input int expected, input string what);
    checks++;
    if (seen != expected) fail($sformatf("%s is %0d, expected %0d", what, seen, expected));
  endtask

  // ---------------------------------------------------------------- SETTINGS
  task automatic set_mode(input bit eager, input bit two_iter);
    next_eager = eager;
    next_two_iter = two_iter;
  endtask

  task automatic set_cm_mask(input int bits);
    next_cm_mask = bits;
  endtask

  task automatic set_direct_mask(input int im, input int bits);
    next_direct[im] = bits;
  endtask

  task automatic set_om_mask(input int bits);
    next_om_mask = bits;
  endtask

  task automatic set_xoff(input int om, input int bits);
    next_xoff[om] = bits;
  endtask

  task automatic enqueue(input int im, input int queue, input int cells);
    arrivals[im][queue] += cells;
  endtask

  // The first valid message on the chosen wire from the next slot on is corrupted.
  task automatic inject_next(input logic [2:0] kind, input int lane, input int im, input int om,
                             input int count);
    next_inject.load = 1'b1;
    next_inject.kind = kind;
    next_inject.lane = lane[0];
    next_inject.im = MOD_W'(im);
    next_inject.om = MOD_W'(om);
    next_inject.count = 16'(count);
  endtask

  task automatic drive_slot_settings();
    ctrl = '0;
    ctrl.eager = next_eager;
    ctrl.two_iter = next_two_iter;
    mask = '0;
    mask.cm = MAX_CMS'(next_cm_mask);
    mask.om = MAX_MODULES'(next_om_mask);
    for (int i = 0; i < K; i++) mask.direct[i] = MAX_MODULES'(next_direct[i]);
  endtask

  task automatic model_settings();
    arb_model_set_mode(int'(next_eager), int'(next_two_iter));
    arb_model_set_cm_mask(next_cm_mask);
    arb_model_set_om_mask(next_om_mask);
    for (int i = 0; i < K; i++) arb_model_set_direct_mask(i, next_direct[i]);
    for (int j = 0; j < K; j++) arb_model_set_xoff(j, next_xoff[j]);
  endtask

  // ---------------------------------------------------------------- RESET
  always @(posedge clk) begin
    if (rst_n) begin
      for (int m = 0; m < K; m++) begin
        for (int b = 0; b < 5; b++) begin
          ia_parity_pulses[m][b] += int'(ia_parity[m][b]);
          oa_parity_pulses[m][b] += int'(oa_parity[m][b]);
        end
      end
    end
  end

  task automatic reset_bench();
    ia_parity_pulses = '{default: '{default: 0}};
    oa_parity_pulses = '{default: '{default: 0}};
    rst_n = 1'b0;
    inject = '0;
    next_inject = '0;
    for (int i = 0; i < K; i++) begin
      enq_counts[i] = '0;
      credit[i] = '0;
      credit_valid[i] = 1'b0;
      om_xoff[i] = '0;
      ia_reg_req[i] = '0;
      oa_reg_req[i] = '0;
      next_xoff[i] = 0;
      for (int q = 0; q < IM_QUEUES; q++) begin
        q_len[i][q] = 0;
        arrivals[i][q] = 0;
        planned[i][q] = 0;
        cut[i][q] = 0;
      end
    end
    cn_reg_req = '0;
    drive_slot_settings();
    repeat (3) @(negedge clk);

    arb_model_init(K, CMS);
    model_settings();
    slot  = 0;
    rst_n = 1'b1;
  endtask

  task automatic default_settings();
    next_eager = 1'b0;
    next_two_iter = 1'b0;
    next_cm_mask = (1 << CMS) - 1;
    next_om_mask = direct_all();
    for (int i = 0; i < K; i++) begin
      next_direct[i] = direct_all();
      next_xoff[i]   = 0;
    end
  endtask

  // ---------------------------------------------------------------- SLOT STEP
  // Starts in the middle of phase 0 of a slot and ends in the middle of phase 0
  // of the next one. What a test sets before the call takes effect in the next
  // slot: cells are reported at phase 3, settings and xoff from the boundary.
  task automatic garbage_reports();
    for (int i = 0; i < K; i++) begin
      enq_counts[i] = rsf_queue_counts_t'({$urandom, $urandom, $urandom});
      credit[i] = rsf_queue_counts_t'({$urandom, $urandom, $urandom});
      credit_valid[i] = 1'b0;
    end
  endtask

  task automatic compare_state(input string when);
    for (int i = 0; i < K; i++) begin
      for (int q = 0; q < QUEUES; q++) begin
        expect_int(int'(pv_tap[i][q]), arb_model_pv(i, q), $sformatf("%s PV(%0d,%0d)", when, i, q));
      end
      expect_int(int'(accept_ptr_tap[i]), arb_model_accept_ptr(i), $sformatf(
                 "%s accept pointer of IM %0d", when, i));
    end
    for (int j = 0; j < K; j++) begin
      expect_int(int'(grant_ptr_tap[j]), arb_model_grant_ptr(j), $sformatf(
                 "%s grant pointer of OM %0d", when, j));
    end
  endtask

  function automatic int rtl_plan_field(int i, int field);
    if (!plan_valid[i]) return -1;
    case (field)
      F_DIRECT_VALID: return int'(plan[i].direct_valid[K-1:0]);
      F_DIRECT_CLS: return int'(plan[i].direct_cls[K-1:0]);
      2: return int'(plan[i].direct_mcast[K-1:0]);
      F_BULK_VALID: return int'(plan[i].bulk_valid);
      F_BULK_OM: return plan[i].bulk_valid ? int'(plan[i].bulk_om) : 0;
      F_BULK_COUNT0: return plan[i].bulk_valid ? int'(plan[i].bulk_count[0]) : 0;
      default: return plan[i].bulk_valid ? int'(plan[i].bulk_count[1]) : 0;
    endcase
  endfunction

  // Binds the plan to the modelled queues, checks it reads only cells that
  // exist, and cuts a random tail for the credit.
  task automatic read_plan();
    int bulk_owner[K];
    for (int j = 0; j < K; j++) bulk_owner[j] = -1;
    for (int i = 0; i < K; i++) begin
      for (int q = 0; q < IM_QUEUES; q++) begin
        planned[i][q] = 0;
        cut[i][q] = 0;
      end
      plan_seen[i] = plan_valid[i];
      for (int f = 0; f < PLAN_FIELDS; f++)
      rtl_plan[slot%PLAN_HISTORY][i][f] = rtl_plan_field(i, f);
      rtl_drop[slot%PLAN_HISTORY][i] = plan_valid[i] ? int'(plan[i].direct_drop[K-1:0]) : -1;
      if (!plan_valid[i]) continue;
      for (int j = 0; j < K; j++) begin
        if (plan[i].direct_valid[j]) planned[i][uq_index(j, 32'(plan[i].direct_cls[j]))] += 1;
      end
      expect_int(int'(plan[i].direct_valid) >> K, 0, "direct_valid beyond K");
      expect_int(int'(plan[i].direct_mcast), 0, "direct_mcast");
      if (plan[i].bulk_valid) begin
        int om = int'(plan[i].bulk_om);
        expect_int(int'(om < K), 1, $sformatf("bulk_om of IM %0d in range", i));
        expect_int(int'(int'(plan[i].bulk_count[0]) + int'(plan[i].bulk_count[1]) <= CMS), 1,
                   $sformatf("bulk of IM %0d fits the CMs", i));
        if (om < K) begin
          expect_int(bulk_owner[om], -1, $sformatf("second bulk toward OM %0d", om));
          bulk_owner[om] = i;
          planned[i][uq_index(om, 0)] += int'(plan[i].bulk_count[0]);
          planned[i][uq_index(om, 1)] += int'(plan[i].bulk_count[1]);
        end
      end
      for (int q = 0; q < QUEUES; q++) begin
        checks++;
        if (planned[i][q] > q_len[i][q]) begin
          fail($sformatf(
               "IM %0d plans %0d cells of queue %0d holding %0d", i, planned[i][q], q, q_len[i][q]
               ));
        end
        if (planned[i][q] > 0 && $urandom_range(99) < cut_percent) begin
          cut[i][q] = $urandom_range(planned[i][q], 1);
        end
      end
    end
  endtask

  // One process runs every slot step, so that the step is compiled once.
  int unsigned steps_requested;
  int unsigned steps_done;

  task automatic step_slot();
    int unsigned target;
    target = steps_done + 1;
    steps_requested++;
    wait (steps_done >= target);
  endtask

  initial begin : slot_driver
    steps_requested = 0;
    steps_done = 0;
    forever begin
      wait (steps_requested > steps_done);
      run_step();
      steps_done++;
    end
  end

  task automatic run_step();
    // Phase 0
    checks++;
    if (phase != 2'd0) fail("bench lost slot alignment");
    if (model_on) begin
      arb_model_slot();
      for (int i = 0; i < K; i++) begin
        for (int f = 0; f < PLAN_FIELDS; f++) model_plan[i][f] = arb_model_plan(i, f);
      end
    end
    garbage_reports();
    inject = '0;

    // Phase 1
    @(negedge clk);
    read_plan();
    for (int j = 0; j < K; j++) begin
      for (int l = 0; l < LANES; l++) begin
        for (int i = 0; i < K; i++) grants_seen += int'(om_gnt[j][l][i].valid);
      end
    end
    if (model_on) begin
      for (int i = 0; i < K; i++) begin
        for (int f = 0; f < PLAN_FIELDS; f++) begin
          if (f == 2) continue;
          expect_int(rtl_plan_field(i, f), model_plan[i][f], $sformatf(
                     "plan of IM %0d field %0d", i, f));
          if (model_plan[i][f] < 0 || rtl_plan_field(i, f) < 0) break;
        end
      end
    end

    // Phase 2
    @(negedge clk);

    // Phase 3
    @(negedge clk);
    if (model_on) begin
      for (int i = 0; i < K; i++) begin
        for (int q = 0; q < QUEUES; q++) begin
          expect_int(int'(pv_tap[i][q]), arb_model_pv(i, q), $sformatf("PV(%0d,%0d)", i, q));
        end
        expect_int(int'(accept_ptr_tap[i]), arb_model_accept_ptr(i), $sformatf(
                   "accept pointer of IM %0d", i));
      end
    end
    for (int i = 0; i < K; i++) begin
      enq_counts[i] = '0;
      credit[i] = '0;
      credit_valid[i] = plan_seen[i];
      for (int q = 0; q < IM_QUEUES; q++) begin
        q_len[i][q] += arrivals[i][q] - planned[i][q] + cut[i][q];
        if (arrivals[i][q] > 15) fail($sformatf("bench reports %0d cells at once", arrivals[i][q]));
        enq_counts[i].count[q] = 4'(arrivals[i][q]);
        credit[i].count[q] = 4'(cut[i][q]);
        if (model_on && arrivals[i][q] != 0) arb_model_enqueue(i, q, arrivals[i][q]);
        if (model_on && cut[i][q] != 0) arb_model_credit(i, q, cut[i][q]);
        arrivals[i][q] = 0;
      end
    end
    for (int j = 0; j < K; j++) om_xoff[j] = NUM_CLASSES'(next_xoff[j]);
    if (model_on) model_settings();
    inject = next_inject;
    next_inject = '0;

    // Next phase 0
    @(negedge clk);
    drive_slot_settings();
    slot++;
    if (model_on) compare_state("slot start");
  endtask

  task automatic run_slots(input int count);
    repeat (count) step_slot();
  endtask

  // ---------------------------------------------------------------- REGISTER ACCESS
  // Accesses run between slot steps in a process of their own.
  task automatic reg_read(input int unit, input int index, input logic [15:0] addr,
                          output logic [31:0] data);
    rsf_reg_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.addr = addr;
    @(posedge clk);
    #1;
    case (unit)
      0: ia_reg_req[index] = request;
      1: oa_reg_req[index] = request;
      default: cn_reg_req = request;
    endcase
    @(posedge clk);
    #1;
    ia_reg_req[index%K] = '0;
    oa_reg_req[index%K] = '0;
    cn_reg_req = '0;
    case (unit)
      0: data = ia_reg_rsp[index].rdata;
      1: data = oa_reg_rsp[index].rdata;
      default: data = cn_reg_rsp.rdata;
    endcase
    case (unit)
      0: expect_int(int'(ia_reg_rsp[index].ready), 1, "IA register ready");
      1: expect_int(int'(oa_reg_rsp[index].ready), 1, "OA register ready");
      default: expect_int(int'(cn_reg_rsp.ready), 1, "network register ready");
    endcase
  endtask

  task automatic reg_write(input int unit, input int index, input logic [15:0] addr);
    rsf_reg_req_t request;
    request = '0;
    request.valid = 1'b1;
    request.write = 1'b1;
    request.addr = addr;
    request.wdata = $urandom;
    @(posedge clk);
    #1;
    case (unit)
      0: ia_reg_req[index] = request;
      1: oa_reg_req[index] = request;
      default: cn_reg_req = request;
    endcase
    @(posedge clk);
    #1;
    ia_reg_req[index%K] = '0;
    oa_reg_req[index%K] = '0;
    cn_reg_req = '0;
  endtask

  `include "arb_tests.svh"

  // ---------------------------------------------------------------- MAIN
  initial begin
    string test;
    int unsigned seed;
    done = 1'b0;
    errors = 0;
    checks = 0;
    grants_seen = 0;
    cut_percent = 0;
    rst_n = 1'b0;
    model_on = 1'b1;
    inject = '0;
    default_settings();
    drive_slot_settings();
    wait (active);
    if (!$value$plusargs("test=%s", test)) test = "directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("arbiters %0dx%0d with %0d CMs: test %s seed %0d", K, K, CMS, test, seed);

    @(negedge clk);
    case (test)
      "directed": run_directed();
      "random": run_random();
      default: fail($sformatf("unknown test %s", test));
    endcase

    if (checks == 0) fail("no checks ran");
    $display("arbiters: %0d checks, %0d grants, %0d errors", checks, grants_seen, errors);
    done = 1'b1;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
