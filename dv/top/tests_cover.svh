  // ---------------------------------------------------------------- FUNCTIONAL COVERAGE
  // Everything here is sampled from the ports, the APB bus, the link-beat
  // probes and the checks of the tests, never from inside the fabric.

  // Targets of cg_top_inject, shared with the fault tests
  localparam int COVER_MESSAGE = 0;  // + kind * 2 + lane, kind 0 request to 4 xoff
  localparam int COVER_LINK = 10;  // + link kind * 4 + bit, link kind 0 direct, 1 IM to CM, 2 CM to OM
  localparam int COVER_SETUP = 22;
  localparam int COVER_IM_RAM = 23;  // + request, 0 single, 1 double, 2 pointer
  localparam int COVER_OM_RAM = 26;  // + request
  localparam int COVER_CM_FAIL = 29;
  localparam int COVER_CM_SILENT = 30;

  // Corner cases of cg_top_corner
  localparam int CORNER_REMOVED_AT_ACCEPT = 0;
  localparam int CORNER_Y_DOWN_THRESHOLD = 1;
  localparam int CORNER_Y_UP_THRESHOLD = 2;
  localparam int CORNER_Y_DOWN_EAGER = 3;
  localparam int CORNER_Y_UP_EAGER = 4;
  localparam int CORNER_BULK_DIRECT_DOWN = 5;
  localparam int CORNER_ECC_HEAD = 6;
  localparam int CORNER_MCAST_XOFF = 7;

  // Settings as written on the APB bus, and the traffic the generator makes
  bit cover_eager = 1'b0;
  bit cover_two_iter = 1'b0;
  int cover_cm_mask = (1 << C) - 1;
  int cover_pattern = -1;  // -1 no generated traffic
  int cover_y;
  int cover_corner_value;
  int cover_target;
  int cover_message_kind;
  int cover_message_lane;
  int cover_xoff_edge;  // class * 2 + rise
  int cover_fanout;
  int cover_module;  // 0 IM, 1 OM, 2 CM
  bit cover_loaded;
  longint cover_removal_slot = -100;
  logic [1:0] cover_xoff_seen[K];

  covergroup cg_top_arb;
    cp_mode: coverpoint cover_eager {bins threshold = {1'b0}; bins eager = {1'b1};}
    cp_iters: coverpoint cover_two_iter {bins one = {1'b0}; bins two = {1'b1};}
    cp_y: coverpoint cover_y {bins y[] = {[0 : 7]};}
    cp_pattern: coverpoint cover_pattern {
      bins uniform = {0};
      bins trans_diagonal = {1};
      bins bi_diagonal = {2};
      bins spread = {3};
    }
    x_mode_iters_y_pattern: cross cp_mode, cp_iters, cp_y, cp_pattern;
  endgroup

  covergroup cg_top_corner;
    cp_corner: coverpoint cover_corner_value {
      bins removed_at_accept = {CORNER_REMOVED_AT_ACCEPT};
      bins y_down_threshold = {CORNER_Y_DOWN_THRESHOLD};
      bins y_up_threshold = {CORNER_Y_UP_THRESHOLD};
      bins y_down_eager = {CORNER_Y_DOWN_EAGER};
      bins y_up_eager = {CORNER_Y_UP_EAGER};
      bins bulk_direct_down = {CORNER_BULK_DIRECT_DOWN};
      bins ecc_head = {CORNER_ECC_HEAD};
      bins mcast_xoff = {CORNER_MCAST_XOFF};
    }
  endgroup

  covergroup cg_top_inject;
    cp_target: coverpoint cover_target {
      bins request_lane0 = {COVER_MESSAGE + 0};
      bins request_lane1 = {COVER_MESSAGE + 1};
      bins grant_lane0 = {COVER_MESSAGE + 2};
      bins grant_lane1 = {COVER_MESSAGE + 3};
      bins accept_lane0 = {COVER_MESSAGE + 4};
      bins accept_lane1 = {COVER_MESSAGE + 5};
      bins confirm_lane0 = {COVER_MESSAGE + 6};
      bins confirm_lane1 = {COVER_MESSAGE + 7};
      bins xoff_lane0 = {COVER_MESSAGE + 8};
      bins xoff_lane1 = {COVER_MESSAGE + 9};
      bins direct_data_low = {COVER_LINK + 0};
      bins direct_side_low = {COVER_LINK + 1};
      bins direct_kind = {COVER_LINK + 2};
      bins direct_data_high = {COVER_LINK + 3};
      bins cm_in_data_low = {COVER_LINK + 4};
      bins cm_in_side_low = {COVER_LINK + 5};
      bins cm_in_kind = {COVER_LINK + 6};
      bins cm_in_data_high = {COVER_LINK + 7};
      bins cm_out_data_low = {COVER_LINK + 8};
      bins cm_out_side_low = {COVER_LINK + 9};
      bins cm_out_kind = {COVER_LINK + 10};
      bins cm_out_data_high = {COVER_LINK + 11};
      bins setup = {COVER_SETUP};
      bins im_ram_single = {COVER_IM_RAM + 0};
      bins im_ram_double = {COVER_IM_RAM + 1};
      bins im_ram_pointer = {COVER_IM_RAM + 2};
      bins om_ram_single = {COVER_OM_RAM + 0};
      bins om_ram_double = {COVER_OM_RAM + 1};
      bins om_ram_pointer = {COVER_OM_RAM + 2};
      bins cm_fail = {COVER_CM_FAIL};
      bins cm_silent = {COVER_CM_SILENT};
    }
  endgroup

  covergroup cg_top_message;
    cp_kind: coverpoint cover_message_kind {
      bins request = {0};
      bins grant = {1};
      bins accept = {2};
      bins confirm = {3};
      bins xoff = {4};
    }
    cp_lane: coverpoint cover_message_lane {bins lane0 = {0}; bins lane1 = {1};}
    cp_iters: coverpoint cover_two_iter {bins one = {1'b0}; bins two = {1'b1};}
    // Kind, lane and iteration count are sampled as one value (kind * 4 + lane * 2 + iters),
    // because this simulator drops binsof in a cross and honours ignore_bins of a coverpoint only.
    cp_kind_lane_iters: coverpoint cover_message_kind * 4 + cover_message_lane * 2 + int'(cover_two_iter) {
      bins request_lane0_one = {0};
      bins request_lane0_two = {1};
      ignore_bins request_lane1_one = {2};  // the second lane carries iteration 2 only (Counter pipeline)
      bins request_lane1_two = {3};
      bins grant_lane0_one = {4};
      bins grant_lane0_two = {5};
      ignore_bins grant_lane1_one = {6};  // the second lane carries iteration 2 only (Counter pipeline)
      bins grant_lane1_two = {7};
      bins accept_lane0_one = {8};
      bins accept_lane0_two = {9};
      ignore_bins accept_lane1_one = {10};  // the second lane carries iteration 2 only (Counter pipeline)
      bins accept_lane1_two = {11};
      bins confirm_lane0_one = {12};
      bins confirm_lane0_two = {13};
      ignore_bins confirm_lane1_one = {14};  // the second lane carries iteration 2 only (Counter pipeline)
      bins confirm_lane1_two = {15};
      bins xoff_lane0_one = {16};
      bins xoff_lane0_two = {17};
      bins xoff_lane1_one = {18};
      bins xoff_lane1_two = {19};
    }
  endgroup

  covergroup cg_top_xoff;
    cp_edge: coverpoint cover_xoff_edge {
      bins class0_fall = {0};
      bins class0_rise = {1};
      bins class1_fall = {2};
      bins class1_rise = {3};
    }
  endgroup

  covergroup cg_top_mcast;
    cp_fanout: coverpoint cover_fanout {
      bins one = {1};
      bins two = {2};
      bins three_to_4 = {[3 : 4]};
      bins five_to_8 = {[5 : 8]};
      bins nine_to_16 = {[9 : 16]};
      bins seventeen_to_32 = {[17 : 32]};
      bins thirty_three_to_63 = {[33 : 63]};
      bins all_64 = {64};
    }
  endgroup

  covergroup cg_top_restart;
    cp_module: coverpoint cover_module {bins im = {0}; bins om = {1}; bins cm = {2};}
    cp_load: coverpoint cover_loaded {bins idle = {1'b0}; bins loaded = {1'b1};}
    x_module_load: cross cp_module, cp_load;
  endgroup

  cg_top_arb cover_arb = new;
  cg_top_corner cover_corner_group = new;
  cg_top_inject cover_inject_group = new;
  cg_top_message cover_message_group = new;
  cg_top_xoff cover_xoff_group = new;
  cg_top_mcast cover_mcast_group = new;
  cg_top_restart cover_restart_group = new;

  function automatic void cover_corner(int which);
    cover_corner_value = which;
    cover_corner_group.sample();
  endfunction

  // An injection that a test has seen detected and counted
  function automatic void cover_inject(int target);
    cover_target = target;
    cover_inject_group.sample();
    if (target < COVER_LINK) begin
      cover_message_kind = target / 2;
      cover_message_lane = target % 2;
      cover_message_group.sample();
    end
  endfunction

  function automatic longint cover_slot_of(longint at_cycle);
    return (at_cycle - longint'(link_phase)) >>> 2;
  endfunction

  function automatic bit cover_cells_inside();
    return tb_count(COUNT_ACCEPTED) > tb_count(COUNT_DELIVERED) + tb_count(COUNT_LOST);
  endfunction

  // ---------------------------------------------------------------- APB MONITOR
  function automatic void cover_apb_write(logic [23:0] addr, logic [31:0] data);
    if (addr == 24'(tb_reg(REG_CTRL, 0))) begin
      cover_eager = data[0];
      cover_two_iter = data[1];
    end
    if (addr == fr_addr(FR_CM_MASK, 0)) begin
      int old_y = $countones(C'(cover_cm_mask));
      int new_y = $countones(C'(data));
      if ((C'(cover_cm_mask) & ~C'(data)) != '0) cover_removal_slot = cover_slot_of(cycle);
      if (new_y != old_y && (traffic_on || cover_cells_inside())) begin
        if (new_y < old_y) cover_corner(cover_eager ? CORNER_Y_DOWN_EAGER : CORNER_Y_DOWN_THRESHOLD);
        else cover_corner(cover_eager ? CORNER_Y_UP_EAGER : CORNER_Y_UP_THRESHOLD);
      end
      cover_cm_mask = int'(C'(data));
    end
    if (data != 0 && (addr == fr_addr(FR_RESTART_IM, 0) || addr == fr_addr(FR_RESTART_OM, 0) ||
                      addr == fr_addr(FR_RESTART_CM, 0))) begin
      cover_module = addr == fr_addr(FR_RESTART_IM, 0) ? 0 : addr == fr_addr(FR_RESTART_OM, 0) ? 1 : 2;
      cover_loaded = traffic_on || cover_cells_inside();
      cover_restart_group.sample();
    end
  endfunction

  function automatic void cover_apb_read(logic [23:0] addr, logic [31:0] data);
    for (int j = 0; j < K; j++)
      if (addr == fr_addr(FR_OB_XOFF, j)) begin
        for (int c = 0; c < 2; c++)
          if (data[c] != cover_xoff_seen[j][c]) begin
            cover_xoff_edge = c * 2 + int'(data[c]);
            cover_xoff_group.sample();
          end
        cover_xoff_seen[j] = data[1:0];
      end
  endfunction

  always @(posedge clk) begin
    if (in_reset) begin
      cover_eager = 1'b0;
      cover_two_iter = 1'b0;
      cover_cm_mask = (1 << C) - 1;
      for (int j = 0; j < K; j++) cover_xoff_seen[j] = '0;
    end else if (psel && penable && pready && !pslverr) begin
      if (pwrite) cover_apb_write(paddr, pwdata);
      else cover_apb_read(paddr, prdata);
    end
  end

  // ---------------------------------------------------------------- PER SLOT
  // Arbitration settings in every slot with generated traffic
  always @(posedge clk) begin
    if (started && !in_reset && traffic_on && cover_pattern >= 0 && cycle[1:0] == 2'd0) begin
      cover_y = $countones(C'(cover_cm_mask));
      cover_arb.sample();
    end
  end

  // Bulks of the slot on the transmit links, from check_slot_pairs. A match
  // accepted in slot S sends its bulk in S + 5 on lane 0 and S + 4 on lane 1.
  function automatic void cover_slot();
    for (int i = 0; i < K; i++)
      for (int j = 0; j < K; j++) begin
        if (slot_cm[i][j][0] + slot_cm[i][j][1] == 0) continue;
        if (direct_down[i][j]) cover_corner(CORNER_BULK_DIRECT_DOWN);
        if (link_slot == cover_removal_slot + 5 || link_slot == cover_removal_slot + 4)
          cover_corner(CORNER_REMOVED_AT_ACCEPT);
      end
  endfunction

  // Fan-out of a multicast copy at its egress port, from the map its cell was looked up with
  function automatic void cover_copy(logic [BEAT_W-1:0] beat0);
    int id = int'(beat0[159:128]);
    int low = tb_mc_looked_up(id, 0);
    int high = tb_mc_looked_up(id, 1);
    if (low == 0 && high == 0) return;
    cover_fanout = $countones(low) + $countones(high);
    cover_mcast_group.sample();
    if (cover_fanout <= P) fanout_copies[cover_fanout]++;
  endfunction

  // ---------------------------------------------------------------- REGISTER ERRORS
  task automatic cover_access(test_result result, bit write, logic [23:0] addr, bit want_error, string what);
    logic [31:0] value;
    bit error;
    apb_access(write, addr, 32'h0, value, error);
    result.check(error == want_error, $sformatf("%s %s %06x: pslverr %0d, expected %0d", what,
                                                write ? "write to" : "read of", addr, error, want_error));
    if (!write && error)
      result.check(value == 0, $sformatf("%s read of %06x returned %08x with pslverr", what, addr, value));
  endtask

  // Accesses that must end with pslverr, each followed by a normal one, under light traffic.
  task automatic test_register_errors(test_result result);
    int expected[DROP_REASONS];
    logic [31:0] value;
    for (int p = 0; p < P; p++) void'(tb_send_cell(p, (p * 7 + 3) % P, 0, FAULT_NONE));

    // PKT_DISCARDS answers error in the cell build
    for (int i = 0; i < K; i++) begin
      logic [23:0] discards = fr_addr(FR_IB_QUEUED_CELLS, i) + 24'h10;
      cover_access(result, 1'b0, discards, 1'b1, $sformatf("IM %0d PKT_DISCARDS", i));
      cover_access(result, 1'b1, discards, 1'b1, $sformatf("IM %0d PKT_DISCARDS", i));
      cover_access(result, 1'b0, fr_addr(FR_IB_QUEUED_CELLS, i), 1'b0, $sformatf("IM %0d QUEUED_CELLS", i));
    end

    // packet area, module beyond the build, unaligned address
    cover_access(result, 1'b0, 24'h800000, 1'b1, "packet area");
    cover_access(result, 1'b0, fr_addr(FR_IB_QUEUED_CELLS, 0), 1'b0, "IM 0 QUEUED_CELLS");
    if (K < 16) begin
      cover_access(result, 1'b0, 24'h300010 | 24'(K << 16), 1'b1, $sformatf("IM %0d beyond the build", K));
      cover_access(result, 1'b0, fr_addr(FR_IB_QUEUED_CELLS, K - 1), 1'b0, $sformatf("IM %0d QUEUED_CELLS", K - 1));
    end
    cover_access(result, 1'b0, fr_addr(FR_IB_QUEUED_CELLS, 0) + 24'h2, 1'b1, "unaligned IM 0 QUEUED_CELLS");
    cover_access(result, 1'b0, fr_addr(FR_IB_QUEUED_CELLS, 0), 1'b0, "IM 0 QUEUED_CELLS");

    drain();
    for (int p = 0; p < P; p++)
      result.check(tb_port_out(p) == 1, $sformatf("port %0d sent %0d cells", p, tb_port_out(p)));
    no_drops(expected);
    finish(result, expected);
  endtask

  task automatic run_cover_tests(string name, test_result result, output bit found);
    found = 1'b1;
    case (name)
      "register_errors": test_register_errors(result);
      default: found = 1'b0;
    endcase
  endtask
