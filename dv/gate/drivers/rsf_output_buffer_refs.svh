  // Reads only of rows in use, after their look-ahead and never beside a write, as the parent
  // does. Writes take 1 to 4 copies.
  int copies_left[1 << $bits(write_row_i)];  // unannounced copies of each row
  int row;

  task automatic drive_protocol;
    read_i = next_read_i;
    read_row_i = next_row_i;

    write_i = 1'b0;
    if (!read_i && $urandom % 2) begin
      row = $urandom % $size(copies_left);
      for (int step = 0; step < $size(copies_left) && !write_i; step++) begin
        if (copies_left[(row + step) % $size(copies_left)] == 0) begin
          write_i = 1'b1;
          write_row_i = $bits(write_row_i)'((row + step) % $size(copies_left));
        end
      end
      copies_i = $bits(copies_i)'(1 + $urandom % 4);
      if (write_i) copies_left[write_row_i] = int'(copies_i);
    end

    next_read_i = 1'b0;
    if (write_i && $urandom % 4 == 0) begin
      next_read_i = 1'b1;
      next_row_i = write_row_i;
    end else if ($urandom % 2) begin
      row = $urandom % $size(copies_left);
      for (int step = 0; step < $size(copies_left) && !next_read_i; step++) begin
        if (copies_left[(row + step) % $size(copies_left)] != 0) begin
          next_read_i = 1'b1;
          next_row_i = $bits(next_row_i)'((row + step) % $size(copies_left));
        end
      end
    end
    if (next_read_i) copies_left[next_row_i]--;
  endtask
