// Error-injection XOR on one link beat, idle unless a hit, a failing CM or a silent CM is set.
module rsf_link_inject
  import rsf_pkg::*;
(
    input rsf_link_beat_t beat_i,
    input logic hit_i,
    input logic [1:0] bit_i,  // 0 data bit 0, 1 side bit 0, 2 kind bit 0, 3 data bit 255
    input logic fail_i,  // flip data bit 0 of every beat
    input logic silent_i,  // all-zero beat
    output rsf_link_beat_t beat_o
);

  localparam logic [1:0] BIT_DATA_LOW = 2'd0;
  localparam logic [1:0] BIT_SIDE_LOW = 2'd1;
  localparam logic [1:0] BIT_KIND = 2'd2;
  localparam logic [1:0] BIT_DATA_HIGH = 2'd3;

  logic flip_data_low;
  logic flip_side_low;
  logic flip_kind;
  logic flip_data_high;

  // A hit and a failing CM on the same bit are two XORs in series, so they cancel.
  assign flip_data_low = (hit_i && bit_i == BIT_DATA_LOW) ^ fail_i;
  assign flip_side_low = hit_i && bit_i == BIT_SIDE_LOW;
  assign flip_kind = hit_i && bit_i == BIT_KIND;
  assign flip_data_high = hit_i && bit_i == BIT_DATA_HIGH;

  always_comb begin
    beat_o = beat_i;
    beat_o.data[0] = beat_i.data[0] ^ flip_data_low;
    beat_o.data[BEAT_W-1] = beat_i.data[BEAT_W-1] ^ flip_data_high;
    beat_o.side[0] = beat_i.side[0] ^ flip_side_low;
    beat_o.kind[0] = beat_i.kind[0] ^ flip_kind;
    if (silent_i) begin
      beat_o = '0;
    end
  end

endmodule
