// Random push and pop against a reference queue, with resets in mid-traffic.
module tb_fifo;

  localparam int unsigned FIFO_COUNT = 6;
  localparam int unsigned DEPTHS[FIFO_COUNT] = '{2, 1, 3, 4, 5, 8};
  localparam int unsigned ITEM_W = 16;
  localparam int unsigned PHASE_CYCLES = 64;
  localparam time CLOCK_PERIOD = 10;

  typedef struct packed {
    logic [3:0]  channel;
    logic [11:0] payload;
  } item_t;

  logic clk;
  logic rst_n;
  int unsigned seed;
  int unsigned cycles;
  int unsigned errors = 0;
  int unsigned resets = 0;
  bit started = 1'b0;
  event report;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_PERIOD / 2) clk = ~clk;
  end

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %0t %s", $time, message);
  endtask

  for (genvar fifo_index = 0; fifo_index < FIFO_COUNT; fifo_index++) begin : g_fifo
    localparam int unsigned DEPTH = DEPTHS[fifo_index];
    // The first FIFO keeps the default data type.
    localparam int unsigned DATA_W = (fifo_index == 0) ? 8 : ITEM_W;
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               push_valid;
    logic               push_ready;
    logic [ DATA_W-1:0] push_data;
    logic               pop_valid;
    logic               pop_ready;
    logic [ DATA_W-1:0] pop_data;
    logic [COUNT_W-1:0] count;

    if (fifo_index == 0) begin : g_default_type
      rsf_fifo #(
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .push_valid_i(push_valid),
          .push_ready_o(push_ready),
          .push_data_i (push_data),
          .pop_valid_o (pop_valid),
          .pop_ready_i (pop_ready),
          .pop_data_o  (pop_data),
          .count_o     (count)
      );
    end else begin : g_struct_type
      item_t push_item;
      item_t pop_item;

      assign push_item = push_data;
      assign pop_data  = pop_item;

      rsf_fifo #(
          .T    (item_t),
          .DEPTH(DEPTH)
      ) u_fifo (
          .clk_i       (clk),
          .rst_ni      (rst_n),
          .push_valid_i(push_valid),
          .push_ready_o(push_ready),
          .push_data_i (push_item),
          .pop_valid_o (pop_valid),
          .pop_ready_i (pop_ready),
          .pop_data_o  (pop_item),
          .count_o     (count)
      );
    end

    // REFERENCE AND CHECKS
    logic [DATA_W-1:0] reference[$];
    int unsigned cycles_out_of_reset = 0;
    int unsigned pushes = 0;
    int unsigned pops = 0;
    int unsigned full_cycles = 0;
    int unsigned empty_cycles = 0;
    int unsigned both_cycles = 0;
    int unsigned first_cycle_pushes = 0;

    initial
      forever begin
        @(posedge clk);
        if (!rst_n) begin
          reference.delete();
          cycles_out_of_reset = 0;
          if (push_ready || pop_valid) begin
            fail($sformatf("depth %0d handshake open in reset", DEPTH));
          end
        end else begin
          if (32'(count) != reference.size()) begin
            fail($sformatf("depth %0d count %0d, reference %0d", DEPTH, count, reference.size()));
          end
          if (pop_valid != (reference.size() != 0)) begin
            fail($sformatf(
                 "depth %0d pop_valid %b with %0d queued", DEPTH, pop_valid, reference.size()));
          end
          if (push_ready != (cycles_out_of_reset > 0 && reference.size() != DEPTH)) begin
            fail($sformatf(
                 "depth %0d push_ready %b with %0d queued", DEPTH, push_ready, reference.size()));
          end
          if (reference.size() == DEPTH) full_cycles++;
          if (reference.size() == 0) empty_cycles++;
          if (push_valid && push_ready && pop_valid && pop_ready) both_cycles++;
          if (push_valid && cycles_out_of_reset == 0) first_cycle_pushes++;

          if (pop_valid && pop_ready) begin
            if (reference.size() == 0) begin
              fail($sformatf("depth %0d pop from empty reference", DEPTH));
            end else if (pop_data !== reference[0]) begin
              fail($sformatf("depth %0d popped %h, expected %h", DEPTH, pop_data, reference[0]));
              void'(reference.pop_front());
            end else begin
              void'(reference.pop_front());
            end
            pops++;
          end
          if (push_valid && push_ready) begin
            reference.push_back(push_data);
            pushes++;
          end
          cycles_out_of_reset++;
        end
      end

    // Every FIFO must have been full, empty, and pushed and popped in one cycle, and must have
    // seen a push offered in the first cycle after a reset.
    initial begin
      @(report);
      $display("depth %0d: %0d pushes, %0d pops, %0d full, %0d empty, %0d both, %0d first", DEPTH,
               pushes, pops, full_cycles, empty_cycles, both_cycles, first_cycle_pushes);
      // A one-entry FIFO takes a push only when empty, so it never pushes and pops together.
      if (full_cycles == 0 || empty_cycles == 0 || (DEPTH > 1 && both_cycles == 0) ||
          first_cycle_pushes == 0) begin
        fail($sformatf("depth %0d missed a corner", DEPTH));
      end
    end

    // STIMULUS
    // Push and pop rates change every phase so the FIFO spends time both full and empty.
    initial begin
      int unsigned push_percent;
      int unsigned pop_percent;
      int unsigned phase_left;
      phase_left = 0;
      push_valid = 1'b0;
      pop_ready  = 1'b0;
      push_data  = '0;
      wait (started);
      process::self().srandom(seed * FIFO_COUNT + fifo_index);
      forever begin
        @(posedge clk);
        #1;
        if (phase_left == 0) begin
          push_percent = $urandom_range(0, 3) * 30 + 10;
          pop_percent  = $urandom_range(0, 3) * 30 + 10;
          phase_left   = PHASE_CYCLES;
        end
        phase_left--;
        push_valid = $urandom_range(0, 99) < push_percent;
        pop_ready  = $urandom_range(0, 99) < pop_percent;
        push_data  = DATA_W'($urandom);
      end
    end
  end

  // RESETS
  // Reset is asserted and released away from the clock edge, in mid-traffic, with the push
  // side driving valid into the first cycle after release.
  initial begin
    int unsigned cycle;
    int unsigned next_reset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("seed %0d cycles %0d", seed, cycles);
    started = 1'b1;
    process::self().srandom(seed);
    cycle = 0;
    // Reset falls after time 0 so that the asynchronous reset sees an edge.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #3 rst_n = 1'b1;
    next_reset = $urandom_range(200, 3000);
    while (cycle < cycles) begin
      @(posedge clk);
      cycle++;
      if (cycle == next_reset) begin
        repeat ($urandom_range(2, 8)) #1;
        rst_n = 1'b0;
        resets++;
        repeat ($urandom_range(1, 3)) @(posedge clk);
        repeat ($urandom_range(2, 8)) #1;
        rst_n = 1'b1;
        next_reset = cycle + $urandom_range(200, 3000);
      end
    end

    ->report;
    #1;
    $display("%0d resets, %0d errors", resets, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
