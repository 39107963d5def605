// Tiling of a one-read one-write RAM onto the ASAP7 128x64 register file macro.
module rsf_ram_1r1w_asap7 #(
    parameter  int unsigned WIDTH  = 64,
    parameter  int unsigned DEPTH  = 128,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    output logic [ WIDTH-1:0] rdata_o
);

  localparam int unsigned MACRO_DEPTH = 128;
  localparam int unsigned MACRO_WIDTH = 64;
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
  localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;
  localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // ADDRESS SPLIT
  logic [MACRO_ADDR_W-1:0] macro_waddr;
  logic [MACRO_ADDR_W-1:0] macro_raddr;
  logic [ROW_W-1:0] write_row;
  logic [ROW_W-1:0] read_row;
  logic [ROW_W-1:0] read_row_q;
  logic [PADDED_WIDTH-1:0] wdata_padded;
  logic [PADDED_WIDTH-1:0] rdata_rows[ROWS];
  logic [PADDED_WIDTH-1:0] rdata_padded;
  logic unused_padding;

  if (ROWS > 1) begin : g_rows
    assign macro_waddr = waddr_i[MACRO_ADDR_W-1:0];
    assign macro_raddr = raddr_i[MACRO_ADDR_W-1:0];
    assign write_row = waddr_i[ADDR_W-1:MACRO_ADDR_W];
    assign read_row = raddr_i[ADDR_W-1:MACRO_ADDR_W];
  end else begin : g_one_row
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);
    assign write_row = '0;
    assign read_row = '0;
  end

  assign wdata_padded = PADDED_WIDTH'(wdata_i);

  // MACRO GRID
  // The write mask is tied to all ones because every write covers the whole word.
  for (genvar row_index = 0; row_index < ROWS; row_index++) begin : g_row
    logic write_select;
    logic read_select;

    assign write_select = we_i && (write_row == ROW_W'(row_index));
    assign read_select  = re_i && (read_row == ROW_W'(row_index));

    for (genvar column = 0; column < COLUMNS; column++) begin : g_column
      localparam int unsigned LOW = column * MACRO_WIDTH;

      fakeregfile_128x64 u_macro (
          .wclk     (clk_i),
          .wen_in   (write_select),
          .waddr_in (macro_waddr),
          .wdata_in (wdata_padded[LOW+:MACRO_WIDTH]),
          .wmask_in ({MACRO_WIDTH{1'b1}}),
          .rclk     (clk_i),
          .ren_in   (read_select),
          .raddr_in (macro_raddr),
          .rdata_out(rdata_rows[row_index][LOW+:MACRO_WIDTH])
      );
    end
  end

  // READ SELECT
  always_ff @(posedge clk_i) begin
    if (re_i) begin
      read_row_q <= read_row;
    end
  end

  assign rdata_padded = rdata_rows[read_row_q];
  assign rdata_o = rdata_padded[WIDTH-1:0];
  assign unused_padding = ^{rdata_padded, wdata_padded};

endmodule
