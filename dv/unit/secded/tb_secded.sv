// Checks rsf_secded_enc and rsf_secded_dec with every single flip and random double flips.
module tb_secded;

  localparam int unsigned WIDTH_COUNT = 5;
  localparam int unsigned WIDTHS[WIDTH_COUNT] = '{320, 64, 57, 26, 8};
  localparam int unsigned EXPECTED_CHECK_W[WIDTH_COUNT] = '{10, 8, 7, 6, 5};

  // Reference code size, written apart from the design: the smallest r with 2**r >= k + r + 1,
  // plus the overall parity bit.
  function automatic int unsigned reference_check_w(int unsigned data_w);
    for (int unsigned bits = 1; bits < 32; bits++) begin
      if ((64'(1) << bits) >= 64'(data_w) + 64'(bits) + 1) return bits + 1;
    end
    return 0;
  endfunction

  int unsigned seed;
  int unsigned words;
  int unsigned pairs;
  int unsigned exhaustive;
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned finished = 0;
  bit started = 1'b0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s", message);
  endtask

  for (genvar width_index = 0; width_index < WIDTH_COUNT; width_index++) begin : g_width
    localparam int unsigned DATA_W = WIDTHS[width_index];
    localparam int unsigned CHECK_W = reference_check_w(DATA_W);
    localparam int unsigned HAMMING_W = CHECK_W - 1;
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [ DATA_W-1:0] data;
    logic [CHECK_W-1:0] check;
    logic [ DATA_W-1:0] received_data;
    logic [CHECK_W-1:0] received_check;
    logic [ DATA_W-1:0] corrected;
    logic               single;
    logic               double;

    rsf_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data_i (data),
        .check_o(check)
    );

    rsf_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .data_i  (received_data),
        .check_i (received_check),
        .data_o  (corrected),
        .single_o(single),
        .double_o(double)
    );

    // Reference encoder over an explicit codeword, positions 1 upwards, powers of two for check
    // bits, data bits in index order, overall parity last.
    function automatic logic [CHECK_W-1:0] reference_check(logic [DATA_W-1:0] value);
      logic [CHECK_W-1:0] result = '0;
      int unsigned data_index = 0;
      for (int unsigned position = 1; data_index < DATA_W; position++) begin
        if ((position & (position - 1)) != 0) begin
          for (int unsigned bit_index = 0; bit_index < HAMMING_W; bit_index++) begin
            if (position[bit_index]) result[bit_index] ^= value[data_index];
          end
          data_index++;
        end
      end
      result[HAMMING_W] = ^{value, result[HAMMING_W-1:0]};
      return result;
    endfunction

    // Hamming position of a codeword bit: data first, then check bits, overall parity at 0.
    function automatic int unsigned code_position(int unsigned flip);
      int unsigned data_index = 0;
      if (flip >= DATA_W + HAMMING_W) return 0;
      if (flip >= DATA_W) return 1 << (flip - DATA_W);
      for (int unsigned position = 1;; position++) begin
        if ((position & (position - 1)) != 0) begin
          if (data_index == flip) return position;
          data_index++;
        end
      end
    endfunction

    function automatic logic [CODE_W-1:0] random_word();
      logic [CODE_W-1:0] value;
      for (int unsigned bit_index = 0; bit_index < CODE_W; bit_index++) begin
        value[bit_index] = 1'($urandom);
      end
      return value;
    endfunction

    // Flips the given codeword bits (index below DATA_W is data, above is check) and decodes.
    task automatic decode(input logic [CODE_W-1:0] flips);
      {received_check, received_data} = {check, data} ^ flips;
      #1;
      checks++;
    endtask

    task automatic check_word(input logic [DATA_W-1:0] value);
      int unsigned first;
      int unsigned second;
      data = value;
      #1;
      if (check !== reference_check(value)) begin
        fail($sformatf("width %0d check %h, reference %h", DATA_W, check, reference_check(value)));
      end

      decode('0);
      if (corrected !== data || single || double) begin
        fail($sformatf("width %0d clean word: single %b double %b", DATA_W, single, double));
      end

      for (int unsigned flip = 0; flip < CODE_W; flip++) begin
        decode(CODE_W'(1) << flip);
        if (corrected !== data || !single || double) begin
          fail($sformatf(
               "width %0d flip %0d: data ok %b single %b double %b",
               DATA_W,
               flip,
               corrected === data,
               single,
               double
               ));
        end
      end

      for (int unsigned pair = 0; pair < pairs; pair++) begin
        first  = $urandom_range(0, CODE_W - 1);
        second = $urandom_range(0, CODE_W - 2);
        if (second >= first) second++;
        decode((CODE_W'(1) << first) | (CODE_W'(1) << second));
        if (single || !double) begin
          fail($sformatf(
               "width %0d flips %0d %0d: single %b double %b", DATA_W, first, second, single, double
               ));
        end
      end
    endtask

    // Three flips look like one to the overall parity. The decoder may then miscorrect, which
    // the code allows, but must call the word uncorrectable when the syndrome points past the
    // last position, and must never call it clean.
    task automatic check_triples(input logic [DATA_W-1:0] value);
      int unsigned flips[3];
      int unsigned syndrome;
      data = value;
      #1;
      for (int unsigned triple = 0; triple < pairs; triple++) begin
        // Three distinct positions: each later draw skips the earlier ones in ascending order.
        flips[0] = $urandom_range(0, CODE_W - 1);
        flips[1] = $urandom_range(0, CODE_W - 2);
        if (flips[1] >= flips[0]) flips[1]++;
        flips[2] = $urandom_range(0, CODE_W - 3);
        if (flips[2] >= ((flips[0] < flips[1]) ? flips[0] : flips[1])) flips[2]++;
        if (flips[2] >= ((flips[0] < flips[1]) ? flips[1] : flips[0])) flips[2]++;
        syndrome = code_position(flips[0]) ^ code_position(flips[1]) ^ code_position(flips[2]);
        decode((CODE_W'(1) << flips[0]) | (CODE_W'(1) << flips[1]) | (CODE_W'(1) << flips[2]));
        if (single == double || single != (syndrome <= DATA_W + HAMMING_W)) begin
          fail($sformatf(
               "width %0d flips %p syndrome %0d: single %b double %b",
               DATA_W,
               flips,
               syndrome,
               single,
               double
               ));
        end
      end
    endtask

    task automatic check_all_pairs(input logic [DATA_W-1:0] value);
      data = value;
      #1;
      for (int unsigned first = 0; first < CODE_W; first++) begin
        for (int unsigned second = first + 1; second < CODE_W; second++) begin
          decode((CODE_W'(1) << first) | (CODE_W'(1) << second));
          if (single || !double) begin
            fail($sformatf(
                 "width %0d all pairs %0d %0d: single %b double %b",
                 DATA_W,
                 first,
                 second,
                 single,
                 double
                 ));
          end
        end
      end
    endtask

    initial begin
      wait (started);
      process::self().srandom(seed * WIDTH_COUNT + width_index);
      if (CHECK_W != EXPECTED_CHECK_W[width_index] || $bits(check) != CHECK_W) begin
        fail($sformatf("width %0d check width %0d", DATA_W, $bits(check)));
      end

      check_word('0);
      check_word('1);
      for (int unsigned bit_index = 0; bit_index < DATA_W; bit_index++) begin
        check_word(DATA_W'(1) << bit_index);
      end
      for (int unsigned word = 0; word < words; word++) begin
        check_word(DATA_W'(random_word()));
        check_triples(DATA_W'(random_word()));
      end
      check_all_pairs('0);
      for (int unsigned word = 0; word < exhaustive; word++) begin
        check_all_pairs(DATA_W'(random_word()));
      end
      $display("width %0d check width %0d done", DATA_W, CHECK_W);
      finished++;
    end
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("words=%d", words)) words = 100;
    if (!$value$plusargs("pairs=%d", pairs)) pairs = 100;
    if (!$value$plusargs("exhaustive=%d", exhaustive)) exhaustive = 1;
    $display("seed %0d words %0d pairs %0d exhaustive %0d", seed, words, pairs, exhaustive);
    started = 1'b1;
    wait (finished == WIDTH_COUNT);
    $display("%0d decodes, %0d errors", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
