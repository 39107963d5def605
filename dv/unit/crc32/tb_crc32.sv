// Checks rsf_crc32 against zlib crc32() over random cells and byte strings.
module tb_crc32;

  localparam int unsigned BEAT_BYTES = 32;
  localparam int unsigned TAG_BYTES = 8;
  localparam int unsigned BEATS = 4;
  localparam int unsigned CELL_BYTES = TAG_BYTES + BEATS * BEAT_BYTES;
  localparam int unsigned MAX_BYTES = 256;
  localparam int unsigned MAX_STRING = 200;
  localparam int unsigned CHECK_BYTES = 9;
  localparam int unsigned ODD_BYTES = 3;
  localparam logic [31:0] CRC_START = 32'hFFFFFFFF;
  localparam logic [31:0] CHECK_VALUE = 32'hCBF43926;

  import "DPI-C" function int unsigned zlib_crc32(
    input int unsigned crc,
    input bit [8*MAX_BYTES-1:0] data,
    input int length
  );

  // CELL CHAIN
  // Tag and beat 0 go through the 40-byte step, beats 1 to 3 through 32-byte steps.
  logic [8*TAG_BYTES-1:0] tag;
  logic [BEATS-1:0][8*BEAT_BYTES-1:0] beats;
  logic [BEATS:0][31:0] cell_crc;

  assign cell_crc[0] = CRC_START;

  rsf_crc32 #(
      .BYTES(TAG_BYTES + BEAT_BYTES)
  ) u_first (
      .crc_i (cell_crc[0]),
      .data_i({beats[0], tag}),
      .crc_o (cell_crc[1])
  );

  for (genvar beat = 1; beat < BEATS; beat++) begin : g_beat
    rsf_crc32 #(
        .BYTES(BEAT_BYTES)
    ) u_step (
        .crc_i (cell_crc[beat]),
        .data_i(beats[beat]),
        .crc_o (cell_crc[beat+1])
    );
  end

  // STRING STEPS
  logic [31:0] wide_crc_in;
  logic [31:0] wide_crc_out;
  logic [8*BEAT_BYTES-1:0] wide_data;
  logic [31:0] byte_crc_in;
  logic [31:0] byte_crc_out;
  logic [7:0] byte_data;
  logic [31:0] odd_crc_in;
  logic [31:0] odd_crc_out;
  logic [8*ODD_BYTES-1:0] odd_data;
  logic [31:0] check_crc_out;
  logic [8*CHECK_BYTES-1:0] check_data;

  rsf_crc32 #(
      .BYTES(BEAT_BYTES)
  ) u_wide (
      .crc_i (wide_crc_in),
      .data_i(wide_data),
      .crc_o (wide_crc_out)
  );

  rsf_crc32 #(
      .BYTES(1)
  ) u_byte (
      .crc_i (byte_crc_in),
      .data_i(byte_data),
      .crc_o (byte_crc_out)
  );

  rsf_crc32 #(
      .BYTES(ODD_BYTES)
  ) u_odd (
      .crc_i (odd_crc_in),
      .data_i(odd_data),
      .crc_o (odd_crc_out)
  );

  rsf_crc32 #(
      .BYTES(CHECK_BYTES)
  ) u_check (
      .crc_i (CRC_START),
      .data_i(check_data),
      .crc_o (check_crc_out)
  );

  int unsigned errors = 0;

  task automatic fail(input string message);
    errors++;
    if (errors <= 10) $display("TEST FAILED: %s", message);
  endtask

  // Byte string through the 32-byte step while a whole beat is left, then the 3-byte step,
  // then single bytes.
  task automatic string_crc(input byte unsigned message[], output logic [31:0] crc);
    int unsigned position = 0;
    crc = CRC_START;
    while (message.size() - position >= BEAT_BYTES) begin
      for (int unsigned index = 0; index < BEAT_BYTES; index++) begin
        wide_data[8*index+:8] = message[position+index];
      end
      wide_crc_in = crc;
      #1;
      crc = wide_crc_out;
      position += BEAT_BYTES;
    end
    while (message.size() - position >= ODD_BYTES) begin
      for (int unsigned index = 0; index < ODD_BYTES; index++) begin
        odd_data[8*index+:8] = message[position+index];
      end
      odd_crc_in = crc;
      #1;
      crc = odd_crc_out;
      position += ODD_BYTES;
    end
    while (position < message.size()) begin
      byte_data   = message[position];
      byte_crc_in = crc;
      #1;
      crc = byte_crc_out;
      position++;
    end
  endtask

  initial begin
    int unsigned seed;
    int unsigned cells;
    int unsigned strings;
    bit [8*MAX_BYTES-1:0] packed_bytes;
    byte unsigned message[];
    logic [31:0] crc;
    int unsigned expected;
    string check_string;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cells=%d", cells)) cells = 10000;
    if (!$value$plusargs("strings=%d", strings)) strings = 2000;
    process::self().srandom(seed);
    $display("seed %0d cells %0d strings %0d", seed, cells, strings);

    // KNOWN CHECK VALUE
    check_string = "123456789";
    for (int unsigned index = 0; index < CHECK_BYTES; index++) begin
      check_data[8*index+:8] = check_string[index];
    end
    #1;
    if (~check_crc_out !== CHECK_VALUE) begin
      fail($sformatf("check value %h, expected %h", ~check_crc_out, CHECK_VALUE));
    end
    packed_bytes = '0;
    packed_bytes[8*CHECK_BYTES-1:0] = check_data;
    if (zlib_crc32(0, packed_bytes, CHECK_BYTES) != CHECK_VALUE) begin
      fail("zlib disagrees with the check value");
    end
    message = new[CHECK_BYTES];
    foreach (message[index]) message[index] = check_string[index];
    string_crc(message, crc);
    if (~crc !== CHECK_VALUE) fail($sformatf("chained check value %h", ~crc));

    // EMPTY STRING
    message = new[0];
    string_crc(message, crc);
    if (~crc !== 32'h0) fail("empty string");

    // RANDOM CELLS
    for (int unsigned cell_index = 0; cell_index < cells; cell_index++) begin
      for (int unsigned word = 0; word < TAG_BYTES / 4; word++) begin
        tag[32*word+:32] = $urandom;
      end
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        for (int unsigned word = 0; word < BEAT_BYTES / 4; word++) begin
          beats[beat][32*word+:32] = $urandom;
        end
      end
      // Sparse and saturated cells reach the all-zero and all-one corners of the table.
      case ($urandom_range(
          0, 15
      ))
        0: begin
          tag   = '0;
          beats = '0;
        end
        1: begin
          tag   = '1;
          beats = '1;
        end
        2: begin
          tag   = 64'(1) << $urandom_range(0, 63);
          beats = '0;
        end
        default: ;
      endcase
      #1;
      packed_bytes = '0;
      packed_bytes[8*CELL_BYTES-1:0] = {beats, tag};
      expected = zlib_crc32(0, packed_bytes, CELL_BYTES);
      if (~cell_crc[BEATS] !== expected) begin
        fail($sformatf("cell %0d crc %h, zlib %h", cell_index, ~cell_crc[BEATS], expected));
      end
    end

    // RANDOM BYTE STRINGS
    for (int unsigned index = 0; index < strings; index++) begin
      message = new[$urandom_range(0, MAX_STRING)];
      foreach (message[position]) message[position] = 8'($urandom);
      packed_bytes = '0;
      foreach (message[position]) packed_bytes[8*position+:8] = message[position];
      string_crc(message, crc);
      expected = zlib_crc32(0, packed_bytes, message.size());
      if (~crc !== expected) begin
        fail($sformatf(
             "string %0d of %0d bytes crc %h, zlib %h", index, message.size(), ~crc, expected));
      end
    end

    $display("checked %0d cells and %0d strings, %0d errors", cells, strings, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
