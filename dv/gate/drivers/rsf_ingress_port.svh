  // Line-card cells, a few short or with a bad check byte
  // Every link is in service and the buffer is empty, so a cell is admitted whenever the random
  // reserve is not zero.
  logic [$bits(s_axis_tdata_i)-1:0] line_beats[4];
  int line_length;
  int line_beat;
  bit line_taken;
  bit started;

  // Header fields, rsf_cell_hdr_t from bit 0: version 4, mcast, tc 3, dest 10, reserved 14,
  // user 80, reserved_high 8, check 8. Unicast ports below 16 exist in both builds.
  task automatic new_cell;
    logic [127:0] header;
    for (int beat = 0; beat < 4; beat++) begin
      for (int word = 0; word < $bits(s_axis_tdata_i) / 32; word++) begin
        line_beats[beat][32*word+:32] = $urandom;
      end
    end
    header = line_beats[0][127:0];
    header[3:0] = 4'h1;
    header[4] = $urandom % 2 == 0;
    if (!header[4]) header[17:8] = 10'($urandom % 16);
    header[31:18] = '0;
    header[119:112] = '0;
    header[127:120] = '0;
    for (int index = 0; index < 15; index++) header[127:120] ^= header[8*index+:8];
    if ($urandom % 16 == 0) header[120] = !header[120];
    line_beats[0][127:0] = header;
    line_length = $urandom % 16 == 0 ? 1 + $urandom % 3 : 4;
  endtask

  // Occupancy, rsf_ib_occupancy_t from bit 0: mcast_cells, min_group_free, used and the port
  // counts, 12 bits each
  task automatic drive_protocol;
    phase_i = phase_i + 2'd1;
    if (!started) begin
      port_index_i = $bits(port_index_i)'($urandom % 16);
      new_cell();
      started = 1'b1;
    end
    mask_i = '1;
    mask_next_i = '1;
    occupancy_i = '0;
    occupancy_i[23:12] = '1;

    if (line_taken) begin
      line_beat++;
      if (line_beat == line_length) begin
        line_beat = 0;
        new_cell();
      end
    end
    if (!s_axis_tvalid_i || line_taken) s_axis_tvalid_i = $urandom % 4 != 0;
    s_axis_tdata_i = line_beats[line_beat];
    s_axis_tlast_i = line_beat == line_length - 1;
  endtask

  task automatic sample_protocol;
    line_taken = s_axis_tvalid_i && s_axis_tready_o;
  endtask
