// Tiling of a single-port RAM onto ASAP7 fakeram macros.
module rsf_ram_sp_asap7 #(
    parameter  int unsigned WIDTH  = 330,
    parameter  int unsigned DEPTH  = 256,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    output logic [ WIDTH-1:0] rdata_o
);

  // MACRO CHOICE
  // The macro depth is the smallest that keeps padding in depth low. The 256-row macros also
  // come 32 and 34 bits wide, so a narrow remainder of a wide word goes to those, unless it is
  // so wide that one more 256-bit macro takes less area.
  localparam int unsigned MACRO_DEPTH =
      (DEPTH > 1024) ? 2048 : (DEPTH > 128) ? 256 : (DEPTH > 64) ? 128 : 64;
  localparam int unsigned MAIN_WIDTH = (MACRO_DEPTH == 2048) ? 39 : (MACRO_DEPTH == 128) ? 64 : 256;
  localparam int unsigned REMAINDER = WIDTH % MAIN_WIDTH;
  localparam int unsigned NARROW_LIMIT = 224;
  localparam bit NARROW_TAIL = (MACRO_DEPTH == 256) && (REMAINDER != 0) &&
      (REMAINDER <= NARROW_LIMIT);
  localparam int unsigned TAIL_WIDTH = ((REMAINDER + 31) / 32 == (REMAINDER + 33) / 34) ? 32 : 34;
  localparam int unsigned MAIN_COLUMNS =
      NARROW_TAIL ? WIDTH / MAIN_WIDTH : (WIDTH + MAIN_WIDTH - 1) / MAIN_WIDTH;
  localparam int unsigned TAIL_COLUMNS =
      NARROW_TAIL ? (REMAINDER + TAIL_WIDTH - 1) / TAIL_WIDTH : 0;
  localparam int unsigned PADDED_WIDTH = MAIN_COLUMNS * MAIN_WIDTH + TAIL_COLUMNS * TAIL_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS SPLIT
  logic [MACRO_ADDR_W-1:0] macro_addr;
  logic [ROW_W-1:0] row;
  logic [ROW_W-1:0] read_row_q;
  logic [PADDED_WIDTH-1:0] wdata_padded;
  logic [PADDED_WIDTH-1:0] rdata_rows[ROWS];
  logic [PADDED_WIDTH-1:0] rdata_padded;
  logic unused_padding;

  if (ROWS > 1) begin : g_rows
    assign macro_addr = addr_i[MACRO_ADDR_W-1:0];
    assign row = addr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign row = '0;
  end

  assign wdata_padded = PADDED_WIDTH'(wdata_i);

  // MACRO GRID
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    logic select;

    assign select = req_i && (row == ROW_W'(row_index));

    for (genvar column = 0; column < MAIN_COLUMNS; column++) begin : g_main
      localparam int unsigned LOW = column * MAIN_WIDTH;

      if (MACRO_DEPTH == 2048) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:MAIN_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:MAIN_WIDTH])
        );
      end else if (MACRO_DEPTH == 256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:MAIN_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:MAIN_WIDTH])
        );
      end else if (MACRO_DEPTH == 128) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:MAIN_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:MAIN_WIDTH])
        );
      end else begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:MAIN_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:MAIN_WIDTH])
        );
      end
    end

    for (genvar column = 0; column < TAIL_COLUMNS; column++) begin : g_tail
      localparam int unsigned LOW = MAIN_COLUMNS * MAIN_WIDTH + column * TAIL_WIDTH;

      if (TAIL_WIDTH == 32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:TAIL_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:TAIL_WIDTH])
        );
      end else begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk_i),
            .ce_in  (select),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_padded[LOW+:TAIL_WIDTH]),
            .rd_out (rdata_rows[row_index][LOW+:TAIL_WIDTH])
        );
      end
    end
  end

  // READ SELECT
  always_ff @(posedge clk_i) begin
    if (req_i && !we_i) begin
      read_row_q <= row;
    end
  end

  assign rdata_padded = rdata_rows[read_row_q];
  assign rdata_o = rdata_padded[WIDTH-1:0];
  assign unused_padding = ^{rdata_padded, wdata_padded};

endmodule
