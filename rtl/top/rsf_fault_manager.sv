// Service masks, link error-rate thresholds, first-error capture, the error log and restarts.
module rsf_fault_manager
  import rsf_pkg::*;
#(
    parameter rsf_cfg_t CFG = RSF_CFG_FULL,
    parameter type reg_req_t = rsf_reg_req_t,
    parameter type reg_rsp_t = rsf_reg_rsp_t,
    localparam int unsigned K = CFG.modules,
    localparam int unsigned C = CFG.cms,
    localparam int unsigned ERR_KINDS = 4,
    localparam int unsigned ERR_W = MAX_LINKS + ERR_KINDS,
    localparam int unsigned IRQ_W = 8
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  logic      [        1:0] phase_i,
    input  logic      [ SLOT_W-1:0] slot_i,
    input  logic      [  ERR_W-1:0] im_err_i        [K],
    input  logic      [  ERR_W-1:0] om_err_i        [K],
    input  logic      [  ERR_W-1:0] cm_err_i        [C],
    input  logic      [      K-1:0] om_drained_i,
    output rsf_mask_t               mask_o,
    output logic      [      K-1:0] im_active_o,
    output rsf_mask_t               mask_next_o,
    output logic      [      K-1:0] im_active_next_o,
    output logic      [      C-1:0] cm_rst_no,
    output logic      [      K-1:0] im_rst_no,
    output logic      [      K-1:0] om_rst_no,
    output logic      [EPOCH_W-1:0] epoch_o         [K],
    output logic      [  IRQ_W-1:0] irq_o,
    input  reg_req_t                reg_req_i,
    output reg_rsp_t                reg_rsp_o
);

  // ---------------------------------------------------------------- EVENT FORMAT
  // Bits of one unit's error vector above its link bits.
  localparam int unsigned ERR_ECC_CORRECTED = MAX_LINKS;
  localparam int unsigned ERR_ECC_UNCORRECTABLE = MAX_LINKS + 1;
  localparam int unsigned ERR_FATAL = MAX_LINKS + 2;
  localparam int unsigned ERR_MESSAGE = MAX_LINKS + 3;

  localparam logic [3:0] KIND_LINK = 4'd0;
  localparam logic [3:0] KIND_ECC_CORRECTED = 4'd1;
  localparam logic [3:0] KIND_ECC_UNCORRECTABLE = 4'd2;
  localparam logic [3:0] KIND_FATAL = 4'd3;
  localparam logic [3:0] KIND_MESSAGE = 4'd4;

  localparam logic [1:0] UNIT_IM = 2'd0;
  localparam logic [1:0] UNIT_OM = 2'd1;
  localparam logic [1:0] UNIT_CM = 2'd2;

  localparam int unsigned IRQ_LINK_TRIP = 0;
  localparam int unsigned IRQ_FATAL = 1;
  localparam int unsigned IRQ_CAPTURE = 2;
  localparam int unsigned IRQ_LINK_ERROR = 3;
  localparam int unsigned IRQ_ECC_CORRECTED = 4;
  localparam int unsigned IRQ_ECC_UNCORRECTABLE = 5;
  localparam int unsigned IRQ_MESSAGE = 6;
  localparam int unsigned IRQ_RESTART_DONE = 7;

  // ---------------------------------------------------------------- SIZES
  localparam int unsigned OM_LINKS = K + C;
  localparam int unsigned SOURCES = 2 * K + C;  // IMs, then OMs, then CMs
  localparam int unsigned SOURCE_W = $clog2(SOURCES);
  localparam int unsigned ERR_INDEX_W = $clog2(ERR_W);
  localparam int unsigned LINK_COUNT_W = 8;
  localparam int unsigned LOG_ENTRIES = 8;
  localparam int unsigned LOG_INDEX_W = $clog2(LOG_ENTRIES);
  localparam int unsigned COUNTER_W = 32;

  // Links with an error counter at each source, by link index at that unit.
  localparam logic [MAX_LINKS-1:0] OM_LINK_BITS = MAX_LINKS'((1 << OM_LINKS) - 1);
  localparam logic [MAX_LINKS-1:0] CM_LINK_BITS = MAX_LINKS'((1 << K) - 1);

  localparam logic [MAX_CMS-1:0] CM_BUILT = MAX_CMS'((1 << C) - 1);
  localparam logic [ERR_KINDS-1:0] ALL_KINDS = '1;
  localparam logic [ERR_W-1:0] IM_ERR_BITS = {ALL_KINDS, MAX_LINKS'(0)};
  localparam logic [ERR_W-1:0] OM_ERR_BITS = {ALL_KINDS, OM_LINK_BITS};
  localparam logic [ERR_W-1:0] CM_ERR_BITS = {ALL_KINDS, CM_LINK_BITS};

  localparam logic [MAX_MODULES-1:0] MODULE_BUILT = MAX_MODULES'((1 << K) - 1);

  function automatic logic [MAX_MODULES-1:0][MAX_MODULES-1:0] direct_built();
    logic [MAX_MODULES-1:0][MAX_MODULES-1:0] built = '0;
    for (int unsigned im = 0; im < K; im++) built[im] = MODULE_BUILT;
    return built;
  endfunction

  localparam logic [MAX_MODULES-1:0][MAX_MODULES-1:0] DIRECT_BUILT = direct_built();

  // ---------------------------------------------------------------- REGISTER OFFSETS
  localparam logic [15:0] REG_CM_MASK = 16'h000;
  localparam logic [15:0] REG_DIRECT_MASK_LO = 16'h004;
  localparam logic [15:0] REG_DIRECT_MASK_HI = 16'h008;
  localparam logic [15:0] REG_OM_MASK = 16'h00C;
  localparam logic [15:0] REG_CM_ACTIVE = 16'h010;
  localparam logic [15:0] REG_DIRECT_ACTIVE_LO = 16'h014;
  localparam logic [15:0] REG_DIRECT_ACTIVE_HI = 16'h018;
  localparam logic [15:0] REG_OM_ACTIVE = 16'h01C;
  localparam logic [15:0] REG_ERR_WINDOW = 16'h020;
  localparam logic [15:0] REG_ERR_THRESHOLD = 16'h024;
  localparam logic [15:0] REG_CM_TRIPPED = 16'h028;
  localparam logic [15:0] REG_DIRECT_TRIPPED_LO = 16'h02C;
  localparam logic [15:0] REG_DIRECT_TRIPPED_HI = 16'h030;
  localparam logic [15:0] REG_FIRST_ERROR = 16'h034;
  localparam logic [15:0] REG_LOG_COUNT = 16'h038;
  localparam logic [15:0] REG_LOG_BASE = 16'h040;
  localparam logic [15:0] REG_EVENTS_BASE = 16'h060;
  localparam logic [15:0] REG_RESTART_CM = 16'h080;
  localparam logic [15:0] REG_RESTART_IM = 16'h084;
  localparam logic [15:0] REG_RESTART_OM = 16'h088;
  localparam logic [15:0] REG_MODULE_RESET = 16'h08C;
  localparam logic [15:0] REG_IM_EPOCH = 16'h090;
  localparam logic [15:0] REG_IM_ACTIVE = 16'h094;

  // Event kinds counted in EVENTS, in log-kind order
  localparam int unsigned EVENT_KINDS = ERR_KINDS + 1;

  // Slots out of service before a module's reset. Four let every cell bound to a CM pass. An IM
  // discards one cell a slot toward each OM, so a full buffer toward one OM needs ib_cells, and
  // an eighth more is margin. An OM waits at least until its last arrivals are written and then
  // for a slot in which it was drained.
  localparam int unsigned CM_DRAIN_SLOTS = 4;
  localparam int unsigned IM_DRAIN_SLOTS = CFG.ib_cells + CFG.ib_cells / 8;
  localparam int unsigned OM_DRAIN_SLOTS = 8;


  // Log and capture word: [31:16] slot, [15] valid, [12:11] unit, [10:8] module, [7:4] link,
  // [3:0] kind.
  typedef struct packed {
    logic [SLOT_W-1:0] slot;
    logic              valid;
    logic [1:0]        reserved;
    logic [1:0]        unit;
    logic [2:0]        module_index;
    logic [3:0]        link;
    logic [3:0]        kind;
  } entry_t;

  // ---------------------------------------------------------------- INPUT STAGE
  // Inputs are registered once, so every use below sees the phase and slot of the event.
  logic [ERR_W-1:0] source_err_q[SOURCES];
  logic [1:0] phase_q;
  logic [SLOT_W-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        source_err_q[source] <= '0;
      end
      phase_q <= '0;
      slot_q  <= '0;
    end else begin
      for (int unsigned im = 0; im < K; im++) begin
        source_err_q[im] <= im_err_i[im] & IM_ERR_BITS;
      end
      for (int unsigned om = 0; om < K; om++) begin
        source_err_q[K+om] <= om_err_i[om] & OM_ERR_BITS;
      end
      for (int unsigned cm = 0; cm < C; cm++) begin
        source_err_q[2*K+cm] <= cm_err_i[cm] & CM_ERR_BITS;
      end
      phase_q <= phase_i;
      slot_q  <= slot_i;
    end
  end

  logic slot_end;
  assign slot_end = phase_q == 2'd3;

  // ---------------------------------------------------------------- REGISTER DECODE
  logic reg_write;
  logic reg_read;
  logic [15:0] reg_addr;
  logic [31:0] reg_wdata;

  assign reg_write = reg_req_i.valid && reg_req_i.write;
  assign reg_read  = reg_req_i.valid && !reg_req_i.write;
  assign reg_addr  = reg_req_i.addr;
  assign reg_wdata = reg_req_i.wdata;

  function automatic logic write_to(logic [15:0] offset);
    return reg_write && reg_addr == offset;
  endfunction

  // ---------------------------------------------------------------- LINK ERROR RATE
  logic [MAX_LINKS-1:0] source_links[SOURCES];
  logic [MAX_LINKS-1:0] link_new[SOURCES];
  logic [15:0] window_q;
  logic [LINK_COUNT_W-1:0] threshold_q;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] trip_direct;  // [im][om]
  logic [MAX_CMS-1:0] trip_cm;

  for (genvar source = 0; source < SOURCES; source++) begin : g_source_links
    assign source_links[source] = source_err_q[source][MAX_LINKS-1:0];
  end

  rsf_fault_link_rate #(
      .CFG(CFG)
  ) u_link_rate (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .slot_end_i    (slot_end),
      .window_write_i(write_to(REG_ERR_WINDOW)),
      .limit_write_i (write_to(REG_ERR_THRESHOLD)),
      .wdata_i       (reg_wdata),
      .link_err_i    (source_links),
      .link_new_o    (link_new),
      .window_o      (window_q),
      .threshold_o   (threshold_q),
      .trip_direct_o (trip_direct),
      .trip_cm_o     (trip_cm)
  );

  // ---------------------------------------------------------------- SERVICE MASKS
  logic [MAX_CMS-1:0] cm_mask_q;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] direct_mask_q;
  logic [MAX_MODULES-1:0] om_mask_q;
  logic [MAX_CMS-1:0] cm_tripped_q;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] direct_tripped_q;
  rsf_mask_t mask_q;
  logic [K-1:0] im_active_q;

  logic [MAX_CMS-1:0] cm_mask_write;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] direct_mask_write;
  logic [MAX_MODULES-1:0] om_mask_write;
  logic [MAX_MODULES-1:0][MAX_MODULES-1:0] direct_tripped_clear;

  always_comb begin
    cm_mask_write = cm_mask_q;
    direct_mask_write = direct_mask_q;
    om_mask_write = om_mask_q;
    direct_tripped_clear = '0;
    if (write_to(REG_CM_MASK)) begin
      cm_mask_write = reg_wdata[MAX_CMS-1:0];
    end
    if (write_to(REG_DIRECT_MASK_LO)) begin
      direct_mask_write[3:0] = reg_wdata;
    end
    if (write_to(REG_DIRECT_MASK_HI)) begin
      direct_mask_write[7:4] = reg_wdata;
    end
    if (write_to(REG_OM_MASK)) begin
      om_mask_write = reg_wdata[MAX_MODULES-1:0];
    end
    if (write_to(REG_DIRECT_TRIPPED_LO)) begin
      direct_tripped_clear[3:0] = reg_wdata;
    end
    if (write_to(REG_DIRECT_TRIPPED_HI)) begin
      direct_tripped_clear[7:4] = reg_wdata;
    end
  end

  // ---------------------------------------------------------------- RESTARTS
  // The mask copy and the restart steps use the same edge into phase 0. A restart written in
  // that cycle already takes the module out at that edge.
  logic restart_boundary;
  logic [MAX_CMS-1:0] cm_restart;
  logic [MAX_CMS-1:0] cm_restarting;
  logic [MAX_CMS-1:0] restart_done;
  logic [K-1:0] im_restart;
  logic [K-1:0] im_restarting;
  logic [K-1:0] im_run;
  logic [K-1:0] im_reset_start;
  logic [K-1:0] im_done;
  logic [K-1:0] om_restart;
  logic [K-1:0] om_restarting;
  logic [K-1:0] om_run;
  logic [K-1:0] om_done;
  logic [K-1:0] unused_reset_start;
  logic [C-1:0] cm_run;
  logic [C-1:0] unused_cm_reset_start;
  logic [MAX_MODULES-1:0] om_done_mask;
  logic [MAX_MODULES-1:0] om_restart_mask;

  assign restart_boundary = phase_i == 2'd3;

  rsf_module_restart #(
      .MODULES    (C),
      .DRAIN_SLOTS(CM_DRAIN_SLOTS)
  ) u_cm_restart (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (restart_boundary),
      .start_i      (write_to(REG_RESTART_CM) ? reg_wdata[C-1:0] : '0),
      .drained_i    ('1),
      .restart_o    (cm_restart[C-1:0]),
      .active_o     (cm_restarting[C-1:0]),
      .run_o        (cm_run),
      .reset_start_o(unused_cm_reset_start),
      .done_o       (restart_done[C-1:0])
  );

  rsf_module_restart #(
      .MODULES    (K),
      .DRAIN_SLOTS(IM_DRAIN_SLOTS)
  ) u_im_restart (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (restart_boundary),
      .start_i      (write_to(REG_RESTART_IM) ? reg_wdata[K-1:0] : '0),
      .drained_i    ('1),
      .restart_o    (im_restart),
      .active_o     (im_restarting),
      .run_o        (im_run),
      .reset_start_o(im_reset_start),
      .done_o       (im_done)
  );

  rsf_module_restart #(
      .MODULES     (K),
      .DRAIN_SLOTS (OM_DRAIN_SLOTS),
      .WAIT_DRAINED(1'b1)
  ) u_om_restart (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .boundary_i   (restart_boundary),
      .start_i      (write_to(REG_RESTART_OM) ? reg_wdata[K-1:0] : '0),
      .drained_i    (om_drained_i),
      .restart_o    (om_restart),
      .active_o     (om_restarting),
      .run_o        (om_run),
      .reset_start_o(unused_reset_start),
      .done_o       (om_done)
  );

  for (genvar cm = C; cm < MAX_CMS; cm++) begin : g_unbuilt
    assign cm_restart[cm] = 1'b0;
    assign cm_restarting[cm] = 1'b0;
    assign restart_done[cm] = 1'b0;
  end

  assign cm_rst_no = cm_run;
  assign im_rst_no = im_run;
  assign om_rst_no = om_run;
  assign om_done_mask = MAX_MODULES'(om_done);
  assign om_restart_mask = MAX_MODULES'(om_restart);

  // The epoch lives here, outside the IM's reset, and advances as the reset starts.
  logic [EPOCH_W-1:0] epoch_q[K];

  for (genvar im = 0; im < K; im++) begin : g_epoch
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        epoch_q[im] <= '0;
      end else if (im_reset_start[im]) begin
        epoch_q[im] <= epoch_q[im] + 1'b1;
      end
    end

    assign epoch_o[im] = epoch_q[im];
  end

  // A trip clears the mask bit in the same cycle as a software write, and the trip wins. The end
  // of a restart puts its CM or OM back in service.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cm_mask_q <= CM_BUILT;
      direct_mask_q <= DIRECT_BUILT;
      om_mask_q <= MODULE_BUILT;
      cm_tripped_q <= '0;
      direct_tripped_q <= '0;
    end else begin
      cm_mask_q <= (cm_mask_write | restart_done) & ~trip_cm & CM_BUILT;
      direct_mask_q <= direct_mask_write & ~trip_direct & DIRECT_BUILT;
      om_mask_q <= (om_mask_write | om_done_mask) & MODULE_BUILT;
      cm_tripped_q <= (cm_tripped_q & ~(write_to(
          REG_CM_TRIPPED
      ) ? reg_wdata[MAX_CMS-1:0] : '0)) | trip_cm;
      direct_tripped_q <= (direct_tripped_q & ~direct_tripped_clear) | trip_direct;
    end
  end

  // Masks move to the units on the edge into phase 0, so they hold for a whole slot. The next
  // values also go out, so the ingress ports can register what they derive from the mask.
  rsf_mask_t mask_next;
  logic [K-1:0] im_active_next;

  always_comb begin
    mask_next = mask_q;
    im_active_next = im_active_q;
    if (phase_i == 2'd3) begin
      im_active_next = ~im_restart;
      mask_next.cm = cm_mask_q & ~cm_restart;
      mask_next.direct = direct_mask_q;
      mask_next.om = om_mask_q & ~om_restart_mask;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      im_active_q <= '1;
      mask_q.cm <= CM_BUILT;
      mask_q.direct <= DIRECT_BUILT;
      mask_q.om <= MODULE_BUILT;
    end else begin
      im_active_q <= im_active_next;
      mask_q <= mask_next;
    end
  end

  assign mask_o = mask_q;
  assign im_active_o = im_active_q;
  assign mask_next_o = mask_next;
  assign im_active_next_o = im_active_next;

  // ---------------------------------------------------------------- EVENT SELECT
  // One event a cycle goes to capture and log: lowest source, then lowest bit. Link bits are
  // taken once per slot.
  logic [ERR_W-1:0] source_event[SOURCES];
  logic [SOURCES-1:0] source_any;
  logic [ERR_INDEX_W-1:0] source_bit[SOURCES];

  function automatic logic [ERR_INDEX_W-1:0] lowest_bit(logic [ERR_W-1:0] vector);
    logic [ERR_INDEX_W-1:0] index = '0;
    for (int bit_index = ERR_W - 1; bit_index >= 0; bit_index--) begin
      if (vector[bit_index]) index = ERR_INDEX_W'(bit_index);
    end
    return index;
  endfunction

  for (genvar source = 0; source < SOURCES; source++) begin : g_event
    assign source_event[source] = {source_err_q[source][ERR_W-1:MAX_LINKS], link_new[source]};
    assign source_any[source]   = source_event[source] != '0;
    assign source_bit[source]   = lowest_bit(source_event[source]);
  end

  logic event_valid;
  logic [SOURCE_W-1:0] event_source;
  entry_t event_entry;

  always_comb begin
    event_source = '0;
    for (int source = SOURCES - 1; source >= 0; source--) begin
      if (source_any[source]) event_source = SOURCE_W'(source);
    end
  end

  assign event_valid = source_any != '0;

  always_comb begin
    logic [ERR_INDEX_W-1:0] bit_index;
    int unsigned source;
    source = 32'(event_source);
    bit_index = source_bit[event_source];
    event_entry = '0;
    event_entry.slot = slot_q;
    event_entry.valid = 1'b1;
    if (source < K) begin
      event_entry.unit = UNIT_IM;
      event_entry.module_index = 3'(source);
    end else if (source < 2 * K) begin
      event_entry.unit = UNIT_OM;
      event_entry.module_index = 3'(source - K);
    end else begin
      event_entry.unit = UNIT_CM;
      event_entry.module_index = 3'(source - 2 * K);
    end
    if (32'(bit_index) < MAX_LINKS) begin
      event_entry.kind = KIND_LINK;
      event_entry.link = 4'(bit_index);
    end else begin
      unique case (32'(bit_index))
        ERR_ECC_CORRECTED: event_entry.kind = KIND_ECC_CORRECTED;
        ERR_ECC_UNCORRECTABLE: event_entry.kind = KIND_ECC_UNCORRECTABLE;
        ERR_FATAL: event_entry.kind = KIND_FATAL;
        ERR_MESSAGE: event_entry.kind = KIND_MESSAGE;
        default: event_entry.kind = KIND_LINK;
      endcase
    end
  end

  // ---------------------------------------------------------------- CAPTURE AND LOG
  entry_t first_q;
  entry_t log_q[LOG_ENTRIES];
  logic [LOG_INDEX_W-1:0] log_pointer_q;
  logic [COUNTER_W-1:0] log_count_q;
  logic first_clear;
  logic log_clear;
  logic capture;

  assign first_clear = write_to(REG_FIRST_ERROR);
  assign log_clear = write_to(REG_LOG_COUNT);
  assign capture = event_valid && (first_clear || !first_q.valid);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '0;
    end else if (capture) begin
      first_q <= event_entry;
    end else if (first_clear) begin
      first_q <= '0;
    end
  end

  // A clear and an event in one cycle leave the event as the only entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned entry = 0; entry < LOG_ENTRIES; entry++) begin
        log_q[entry] <= '0;
      end
      log_pointer_q <= '0;
      log_count_q   <= '0;
    end else if (log_clear) begin
      for (int unsigned entry = 0; entry < LOG_ENTRIES; entry++) begin
        log_q[entry] <= '0;
      end
      log_q[0]      <= event_valid ? event_entry : '0;
      log_pointer_q <= LOG_INDEX_W'(event_valid);
      log_count_q   <= COUNTER_W'(event_valid);
    end else if (event_valid) begin
      log_q[log_pointer_q] <= event_entry;
      log_pointer_q <= log_pointer_q + 1'b1;
      if (log_count_q != '1) begin
        log_count_q <= log_count_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------- EVENT COUNTS
  // Each source's events are counted into a register first, and the sum over the sources is
  // added to the counter a cycle later, to keep the adder tree out of the event path.
  localparam int unsigned SOURCE_COUNT_W = $clog2(MAX_LINKS + 1);
  localparam int unsigned EVENT_STEP_W = $clog2(SOURCES * MAX_LINKS + 1);

  logic [SOURCE_COUNT_W-1:0] source_links_q[SOURCES];
  logic [ERR_KINDS-1:0] source_kinds_q[SOURCES];
  logic [EVENT_KINDS-1:0][EVENT_STEP_W-1:0] event_step;
  logic [EVENT_KINDS-1:0][31:0] event_count;
  logic [ERR_KINDS-1:0] kind_any;
  logic link_any;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        source_links_q[source] <= '0;
        source_kinds_q[source] <= '0;
      end
    end else begin
      for (int unsigned source = 0; source < SOURCES; source++) begin
        source_links_q[source] <= SOURCE_COUNT_W'($countones(link_new[source]));
        source_kinds_q[source] <= source_err_q[source][ERR_W-1:MAX_LINKS];
      end
    end
  end

  always_comb begin
    event_step = '0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      event_step[0] += EVENT_STEP_W'(source_links_q[source]);
      for (int unsigned kind = 0; kind < ERR_KINDS; kind++) begin
        event_step[kind+1] += EVENT_STEP_W'(source_kinds_q[source][kind]);
      end
    end
  end

  for (genvar kind = 0; kind < EVENT_KINDS; kind++) begin : g_events
    rsf_counter #(
        .STEP_W(EVENT_STEP_W)
    ) u_events (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .clear_i(write_to(REG_EVENTS_BASE + 16'(4 * kind))),
        .step_i (event_step[kind]),
        .value_o(event_count[kind])
    );
  end

  // ---------------------------------------------------------------- INTERRUPT CAUSES
  always_comb begin
    kind_any = '0;
    link_any = 1'b0;
    for (int unsigned source = 0; source < SOURCES; source++) begin
      kind_any |= source_err_q[source][ERR_W-1:MAX_LINKS];
      link_any |= source_err_q[source][MAX_LINKS-1:0] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_o <= '0;
    end else begin
      irq_o[IRQ_LINK_TRIP] <= (trip_cm != '0) || (trip_direct != '0);
      irq_o[IRQ_FATAL] <= kind_any[ERR_FATAL-MAX_LINKS];
      irq_o[IRQ_CAPTURE] <= capture;
      irq_o[IRQ_LINK_ERROR] <= link_any;
      irq_o[IRQ_ECC_CORRECTED] <= kind_any[ERR_ECC_CORRECTED-MAX_LINKS];
      irq_o[IRQ_ECC_UNCORRECTABLE] <= kind_any[ERR_ECC_UNCORRECTABLE-MAX_LINKS];
      irq_o[IRQ_MESSAGE] <= kind_any[ERR_MESSAGE-MAX_LINKS];
      irq_o[IRQ_RESTART_DONE] <= restart_done != '0 || im_done != '0 || om_done != '0;
    end
  end

  // ---------------------------------------------------------------- READ
  logic [31:0] read_data;
  logic read_error;
  logic [31:0] im_epochs;
  logic [K-1:0] im_held;
  logic [K-1:0] om_held;
  logic [C-1:0] cm_held;

  assign im_held = ~im_run;
  assign om_held = ~om_run;
  assign cm_held = ~cm_run;

  always_comb begin
    im_epochs = '0;
    for (int im = 0; im < K; im++) im_epochs[EPOCH_W*im+:EPOCH_W] = epoch_q[im];
  end

  always_comb begin
    read_data  = '0;
    read_error = 1'b0;
    if (reg_addr[15:LOG_INDEX_W+2] == REG_LOG_BASE[15:LOG_INDEX_W+2] && reg_addr[1:0] == '0) begin
      read_data = log_q[reg_addr[2+:LOG_INDEX_W]];
    end else if (reg_addr >= REG_EVENTS_BASE && reg_addr < REG_EVENTS_BASE + 16'(4 * EVENT_KINDS)
        && reg_addr[1:0] == '0) begin
      read_data = event_count[reg_addr[4:2]];
    end else begin
      unique case (reg_addr)
        REG_CM_MASK: read_data = 32'(cm_mask_q);
        REG_DIRECT_MASK_LO: read_data = direct_mask_q[3:0];
        REG_DIRECT_MASK_HI: read_data = direct_mask_q[7:4];
        REG_OM_MASK: read_data = 32'(om_mask_q);
        REG_CM_ACTIVE: read_data = 32'(mask_q.cm);
        REG_DIRECT_ACTIVE_LO: read_data = mask_q.direct[3:0];
        REG_DIRECT_ACTIVE_HI: read_data = mask_q.direct[7:4];
        REG_OM_ACTIVE: read_data = 32'(mask_q.om);
        REG_ERR_WINDOW: read_data = 32'(window_q);
        REG_ERR_THRESHOLD: read_data = 32'(threshold_q);
        REG_CM_TRIPPED: read_data = 32'(cm_tripped_q);
        REG_DIRECT_TRIPPED_LO: read_data = direct_tripped_q[3:0];
        REG_DIRECT_TRIPPED_HI: read_data = direct_tripped_q[7:4];
        REG_FIRST_ERROR: read_data = first_q;
        REG_LOG_COUNT: read_data = log_count_q;
        REG_RESTART_CM: read_data = 32'(cm_restarting);
        REG_RESTART_IM: read_data = 32'(im_restarting);
        REG_RESTART_OM: read_data = 32'(om_restarting);
        REG_MODULE_RESET: read_data = {8'd0, 8'(om_held), 8'(im_held), 8'(cm_held)};
        REG_IM_EPOCH: read_data = im_epochs;
        REG_IM_ACTIVE: read_data = 32'(im_active_q);
        default: read_error = 1'b1;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reg_rsp_o <= '0;
    end else begin
      reg_rsp_o.ready <= reg_req_i.valid;
      reg_rsp_o.error <= reg_req_i.valid && read_error;
      reg_rsp_o.rdata <= reg_read ? read_data : '0;
    end
  end

  // ---------------------------------------------------------------- ASSERTIONS
`ifndef SYNTHESIS
  // Assertions sample rst_ni on the clock for disable iff, which Verilator reports as mixed use.
  // verilator lint_off SYNCASYNCNET
  a_mask_at_phase0 :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      rst_ni
  ) && $changed(
      mask_o
  ) |-> phase_i == 2'd0);
  a_cm_built_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mask_o.cm & ~CM_BUILT) == '0);
  a_direct_built_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mask_o.direct & ~DIRECT_BUILT) == '0);
  a_om_built_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mask_o.om & ~MODULE_BUILT) == '0);
  a_response_next_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) reg_rsp_o.ready == $past(
      reg_req_i.valid
  ));
  a_cm_out_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mask_o.cm[C-1:0] & ~cm_rst_no) == '0);
  a_im_out_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (im_active_o & ~im_rst_no) == '0);
  a_om_out_in_reset :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (mask_o.om[K-1:0] & ~om_rst_no) == '0);
  a_trip_only_at_slot_end :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (trip_cm != '0 || trip_direct != '0) |-> slot_end);
  // verilator lint_on SYNCASYNCNET
`endif

endmodule
