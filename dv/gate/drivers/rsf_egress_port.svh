  // Legal cells from the output buffer, with a few misrouted, bad-CRC and sync cells
  localparam logic [31:0] CRC_POLYNOMIAL = 32'hEDB88320;

  logic [$bits(beat_data_i)-1:0] cell_data[4];
  logic [$bits(beat_side_i)-1:0] cell_side[4];
  int cell_beat;
  bit beat_taken;
  bit started;

  // Reflected CRC-32 over the low bytes of data, byte 0 first
  function automatic logic [31:0] crc_bytes(logic [31:0] state,
                                            logic [$bits(beat_data_i)-1:0] data, int bytes);
    for (int index = 0; index < 8 * bytes; index++) begin
      state = (state[0] ^ data[index]) ? (state >> 1) ^ CRC_POLYNOMIAL : state >> 1;
    end
    return state;
  endfunction

  // Tag fields, rsf_tag_t from bit 0: src_port 6, dest_om 3, dest_ports 8, cls, mcast, epoch 4,
  // seq 16. A port below 4 sits in OM 0 in both builds.
  task automatic new_cell;
    logic [31:0] crc;
    for (int beat = 0; beat < 4; beat++) begin
      for (int word = 0; word < $bits(beat_data_i) / 32; word++) begin
        cell_data[beat][32*word+:32] = $urandom;
      end
      cell_side[beat] = {$urandom, $urandom};
    end
    if ($urandom % 8 != 0) begin
      cell_side[0][8:6] = 3'd0;
      cell_side[0][9+port_index_i[1:0]] = 1'b1;
    end
    cell_side[1][0] = $urandom % 16 == 0;

    crc = crc_bytes(32'hFFFF_FFFF, $bits(beat_data_i)'(cell_side[0]), $bits(beat_side_i) / 8);
    for (int beat = 0; beat < 4; beat++) begin
      crc = crc_bytes(crc, cell_data[beat], $bits(beat_data_i) / 8);
    end
    if ($urandom % 8 == 0) crc ^= 32'd1 << ($urandom % 32);
    cell_side[3][31:0] = ~crc;
  endtask

  task automatic drive_protocol;
    phase_i = phase_i + 2'd1;
    if (!started) begin
      port_index_i = $bits(port_index_i)'($urandom % 4);
      new_cell();
      started = 1'b1;
    end

    if (beat_taken) begin
      cell_beat = (cell_beat + 1) % 4;
      if (cell_beat == 0) new_cell();
    end
    if (!beat_valid_i || beat_taken) beat_valid_i = $urandom % 4 != 0;
    beat_data_i = cell_data[cell_beat];
    beat_side_i = cell_side[cell_beat];
    beat_last_i = cell_beat == 3;
  endtask

  task automatic sample_protocol;
    beat_taken = beat_valid_i && beat_ready_o;
  endtask
